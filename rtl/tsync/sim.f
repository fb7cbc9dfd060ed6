-f rtl/tsync/synth.f
