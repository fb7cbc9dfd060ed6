-f rtl/tmr/synth.f
