// cedar_tsync_lock: validity and lock. Classifies each edge event against the window in use
// (first, good, early), declares a missing pulse once the window has closed with no run in it,
// runs the lock state machine and issues one pulse event per decision, one cycle later.
module cedar_tsync_lock (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // Edge timing.
    input  logic                                                       ev_ready_i,
    input  logic                                                       ev_in_window_i,
    input  logic                          [                      31:0] ev_period_i,
    input  cedar_tsync_pkg::local_time_t                               ev_time_i,
    input  logic                                                       ref_valid_i,
    input  logic                                                       overdue_i,
    input  logic                                                       defer_i,
    input  cedar_tsync_pkg::window_t                                   window_i,
    input  cedar_tsync_pkg::local_time_t                               expected_time_i,
    output logic                                                       ev_take_o,
    // Settings: lock count N, loss count M, resync command.
    input  logic                          [cedar_tsync_pkg::RUN_W-1:0] lock_count_i,
    input  logic                          [cedar_tsync_pkg::RUN_W-1:0] loss_count_i,
    input  logic                                                       resync_i,
    // Pulse event and state.
    output logic                                                       pe_valid_o,
    output cedar_tsync_pkg::pulse_event_t                              pe_o,
    output cedar_tsync_pkg::lock_state_e                               state_o,
    output logic                                                       holdover_o,
    output logic                          [cedar_tsync_pkg::RUN_W-1:0] good_run_o,
    output logic                          [cedar_tsync_pkg::RUN_W-1:0] misses_o
);

  import cedar_tsync_pkg::*;

  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  lock_state_e              state_q;
  logic                     holdover_q;
  logic         [RUN_W-1:0] good_run_q;
  logic         [RUN_W-1:0] misses_q;
  logic                     pe_valid_q;
  pulse_event_t             pe_q;
  logic                     resync_pend_q;

  // ---------------------------------------------------------------------------------------
  // Decision: at most one per cycle, none in the cycle of a pulse event
  // ---------------------------------------------------------------------------------------
  logic                     classify;
  logic                     missing;
  logic                     decide;
  logic                     late_event;
  pulse_class_e             decided_class;
  logic         [RUN_W-1:0] good_next_run;
  logic         [RUN_W-1:0] miss_next_run;
  lock_state_e              state_next;
  logic         [RUN_W-1:0] good_run_next;
  logic         [RUN_W-1:0] misses_next;
  logic                     holdover_next;

  // An event from a run that started after the window waits for the missing pulse, which
  // comes first in time.
  assign late_event = !ev_in_window_i && overdue_i;
  assign classify   = ev_ready_i && !pe_valid_q && !late_event;
  assign missing    = ref_valid_i && overdue_i && !defer_i && !pe_valid_q && !classify;
  assign decide     = classify || missing;

  always_comb begin
    if (missing) begin
      decided_class = CLASS_MISSING;
    end else if (state_q == LOCK_SEARCH) begin
      decided_class = CLASS_FIRST;
    end else if (ev_period_i >= window_i.lo && ev_period_i <= window_i.hi) begin
      decided_class = CLASS_GOOD;
    end else begin
      decided_class = CLASS_EARLY;
    end
  end

  assign good_next_run = (good_run_q == RUN_MAX) ? RUN_MAX : good_run_q + RUN_W'(1);
  assign miss_next_run = (misses_q == RUN_MAX) ? RUN_MAX : misses_q + RUN_W'(1);

  // Good run and misses count pulses in a row; a pulse of another class breaks the run (an
  // early pulse leaves the misses as they are).
  always_comb begin
    good_run_next = '0;
    misses_next   = misses_q;
    holdover_next = holdover_q;
    unique case (decided_class)
      CLASS_FIRST: begin
        misses_next   = '0;
        holdover_next = 1'b0;
      end
      CLASS_GOOD: begin
        good_run_next = good_next_run;
        misses_next   = '0;
        holdover_next = 1'b0;
      end
      CLASS_EARLY: begin
      end
      CLASS_MISSING: begin
        misses_next   = miss_next_run;
        holdover_next = 1'b1;
      end
    endcase
  end

  // Lock state machine: the specification's transition table, row by row. The counts are
  // compared with "at least", so lowering N or M takes effect at the next pulse.
  always_comb begin
    state_next = state_q;
    unique case (decided_class)
      CLASS_FIRST: state_next = LOCK_TRACK;
      CLASS_GOOD: begin
        if (state_q == LOCK_TRACK) begin
          state_next = (good_next_run >= lock_count_i) ? LOCK_LOCKED : LOCK_TRACK;
        end else begin
          state_next = LOCK_LOCKED;
        end
      end
      CLASS_EARLY: begin
      end
      CLASS_MISSING: begin
        unique case (state_q)
          LOCK_SEARCH: state_next = LOCK_SEARCH;
          LOCK_TRACK:  state_next = (miss_next_run >= loss_count_i) ? LOCK_SEARCH : LOCK_TRACK;
          LOCK_LOCKED, LOCK_HOLDOVER: begin
            state_next = (miss_next_run >= loss_count_i) ? LOCK_SEARCH : LOCK_HOLDOVER;
          end
        endcase
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= LOCK_SEARCH;
      holdover_q    <= 1'b0;
      good_run_q    <= '0;
      misses_q      <= '0;
      resync_pend_q <= 1'b0;
    end else if (decide) begin
      state_q       <= state_next;
      holdover_q    <= holdover_next;
      good_run_q    <= good_run_next;
      misses_q      <= misses_next;
      resync_pend_q <= resync_pend_q || resync_i;
    end else if (resync_pend_q || resync_i) begin
      // A resync waits for a cycle without a decision, so it never mixes with one.
      state_q       <= LOCK_SEARCH;
      good_run_q    <= '0;
      misses_q      <= '0;
      resync_pend_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pulse event
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pe_valid_q <= 1'b0;
      pe_q       <= '0;
    end else begin
      pe_valid_q <= decide;
      if (decide) begin
        pe_q.class_id <= decided_class;
        pe_q.state    <= state_next;
        pe_q.holdover <= holdover_next;
        if (missing) begin
          pe_q.run_time <= expected_time_i;
          pe_q.period   <= window_i.expected;
        end else begin
          pe_q.run_time <= ev_time_i;
          pe_q.period   <= ref_valid_i ? ev_period_i : '0;
        end
      end
    end
  end

  assign ev_take_o  = classify;
  assign pe_valid_o = pe_valid_q;
  assign pe_o       = pe_q;
  assign state_o    = state_q;
  assign holdover_o = holdover_q;
  assign good_run_o = good_run_q;
  assign misses_o   = misses_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // The state changes only at a decision or a resync, and only along the table's arcs.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      state_q
  ) |-> $past(
      decide || resync_pend_q || resync_i
  ))
  else $error("cedar_tsync_lock: lock state changed without a pulse or a resync");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide && state_q == LOCK_SEARCH |-> state_next inside {LOCK_SEARCH, LOCK_TRACK})
  else $error("cedar_tsync_lock: SEARCH left other than to TRACK");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide && state_q != LOCK_LOCKED && state_next == LOCK_LOCKED |->
                   decided_class == CLASS_GOOD && (state_q != LOCK_TRACK ||
                   good_next_run >= lock_count_i))
  else $error("cedar_tsync_lock: LOCKED entered other than by the N-th good pulse");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide && state_next == LOCK_HOLDOVER |->
                   decided_class == CLASS_MISSING || state_q == LOCK_HOLDOVER)
  else $error("cedar_tsync_lock: HOLDOVER entered other than by a missing pulse");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide && state_q != LOCK_SEARCH && state_next == LOCK_SEARCH |->
                   decided_class == CLASS_MISSING && misses_next >= loss_count_i)
  else $error("cedar_tsync_lock: lock lost other than after M misses in a row");
  // A classified event from the window is never later than the window.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   classify && state_q != LOCK_SEARCH |-> ev_period_i <= window_i.hi)
  else $error("cedar_tsync_lock: event later than the window classified");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pe_valid_o |=> !pe_valid_o)
  else $error("cedar_tsync_lock: pulse events in consecutive cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(classify && missing))
  else $error("cedar_tsync_lock: two decisions in one cycle");

endmodule
