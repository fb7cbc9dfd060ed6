// cedar_tsync_edge_timing: local time of each run start (the candidate), the confirmed edge
// event with its period from the reference, the reference itself with its window in use, the
// window's deadline and the expected time of the next pulse. 48-bit and wider sums are split
// into a 32-bit low part and the rest, with the carry registered between them.
module cedar_tsync_edge_timing (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  cedar_tsync_pkg::local_time_t         local_time_i,
    // Glitch filter.
    input  logic                                 run_start_i,
    input  logic                                 run_active_i,
    input  logic                                 edge_i,
    // Window settings, taken at each change of the reference.
    input  cedar_tsync_pkg::window_t             window_i,
    // Decisions of the lock unit: an edge event classified, and the pulse event.
    input  logic                                 ev_take_i,
    input  logic                                 pe_valid_i,
    input  cedar_tsync_pkg::pulse_class_e        pe_class_i,
    input  cedar_tsync_pkg::local_time_t         pe_run_time_i,
    // Edge event waiting for its class.
    output logic                                 ev_ready_o,
    output logic                                 ev_in_window_o,
    output logic                          [31:0] ev_period_o,
    output cedar_tsync_pkg::local_time_t         ev_time_o,
    // Reference and window.
    output logic                                 ref_valid_o,
    output logic                                 overdue_o,
    output logic                                 defer_o,
    output cedar_tsync_pkg::window_t             window_o,
    output cedar_tsync_pkg::local_time_t         expected_time_o,
    output logic                                 edge_lost_o
);

  import cedar_tsync_pkg::*;

  localparam int unsigned LOW_W = LT_LOW_W;
  localparam int unsigned HIGH_W = LT_HIGH_W;

  local_time_t        cand_time_q;
  logic               cand_in_window_q;
  logic               ev_valid_q;
  logic               ev_ready_q;
  logic               ev_in_window_q;
  local_time_t        ev_time_q;
  logic        [31:0] ev_period_q;
  local_time_t        ref_time_q;
  logic               ref_valid_q;
  window_t            window_q;
  logic        [31:0] deadline_q;
  logic               deadline_valid_q;
  logic               overdue_q;
  local_time_t        expected_time_q;
  logic               expected_carry_q;
  logic               update1_q;
  logic               update2_q;
  logic               edge_lost_q;
  logic               ref_load;
  logic               ev_keep;
  logic               ev_load;

  // ---------------------------------------------------------------------------------------
  // Candidate and edge event
  // ---------------------------------------------------------------------------------------
  // A run that starts no later than the window's last cycle is in the window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_time_q      <= '0;
      cand_in_window_q <= 1'b0;
    end else if (run_start_i) begin
      cand_time_q      <= local_time_i;
      cand_in_window_q <= !overdue_q;
    end
  end

  assign ref_load = pe_valid_i && (pe_class_i != CLASS_EARLY);
  assign ev_keep  = ev_valid_q && !ev_take_i;
  // An edge that comes while the previous event still waits for its class is lost (possible
  // only with the shortest filter width and a pin toggling every cycle at the deadline).
  assign ev_load  = edge_i && !ev_keep;

  // The period is recomputed every cycle from the held event and the reference, so an event
  // that waits across a change of the reference is classified against the new one; it is
  // ready once the period was computed from the reference as it now stands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q     <= 1'b0;
      ev_ready_q     <= 1'b0;
      ev_in_window_q <= 1'b0;
      ev_time_q      <= '0;
      ev_period_q    <= '0;
      edge_lost_q    <= 1'b0;
    end else begin
      edge_lost_q <= edge_i && ev_keep;
      if (ev_load) begin
        ev_valid_q     <= 1'b1;
        ev_ready_q     <= !ref_load;
        ev_in_window_q <= cand_in_window_q;
        ev_time_q      <= cand_time_q;
        ev_period_q    <= cand_time_q[LOW_W-1:0] - ref_time_q[LOW_W-1:0];
      end else if (ev_keep) begin
        ev_ready_q  <= !ref_load;
        ev_period_q <= ev_time_q[LOW_W-1:0] - ref_time_q[LOW_W-1:0];
      end else begin
        ev_valid_q <= 1'b0;
        ev_ready_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reference, window in use, deadline and expected time
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_time_q       <= '0;
      ref_valid_q      <= 1'b0;
      window_q         <= '0;
      deadline_q       <= '0;
      deadline_valid_q <= 1'b0;
      overdue_q        <= 1'b0;
      expected_time_q  <= '0;
      expected_carry_q <= 1'b0;
      update1_q        <= 1'b0;
      update2_q        <= 1'b0;
    end else begin
      update1_q <= ref_load;
      update2_q <= update1_q;
      if (ref_load) begin
        ref_time_q       <= pe_run_time_i;
        ref_valid_q      <= 1'b1;
        window_q         <= window_i;
        deadline_valid_q <= 1'b0;
        overdue_q        <= 1'b0;
      end else begin
        if (update1_q) begin
          deadline_q <= ref_time_q[LOW_W-1:0] + window_q.hi;
          {expected_carry_q, expected_time_q[LOW_W-1:0]} <=
              {1'b0, ref_time_q[LOW_W-1:0]} + {1'b0, window_q.expected};
        end
        if (update2_q) begin
          expected_time_q[LT_W-1:LOW_W] <= ref_time_q[LT_W-1:LOW_W] + HIGH_W'(expected_carry_q);
          deadline_valid_q <= 1'b1;
        end
        // The local time steps by one each cycle, so the low halves meet exactly once.
        if (deadline_valid_q && (local_time_i[LOW_W-1:0] == deadline_q)) begin
          overdue_q <= 1'b1;
        end
      end
    end
  end

  assign ev_ready_o = ev_ready_q;
  assign ev_in_window_o = ev_in_window_q;
  assign ev_period_o = ev_period_q;
  assign ev_time_o = ev_time_q;
  assign ref_valid_o = ref_valid_q;
  assign overdue_o = overdue_q;
  // A run in the window, being filtered or confirmed, is decided before a missing pulse is. In
  // its first cycle the candidate flag is still the previous run's; a run that starts while
  // overdue is not in the window, and one that starts earlier leaves nothing to defer yet.
  assign defer_o = (cand_in_window_q && ((run_active_i && !run_start_i) || edge_i)) ||
      (ev_valid_q && ev_in_window_q);
  assign window_o = window_q;
  assign expected_time_o = expected_time_q;
  assign edge_lost_o = edge_lost_q;

  // The deadline and the expected time are ready long before the window closes.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update2_q |-> (local_time_i[LOW_W-1:0] - ref_time_q[LOW_W-1:0]) < window_q.lo)
  else $error("cedar_tsync_edge_timing: deadline computed after the window opened");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_ready_o |-> ev_valid_q)
  else $error("cedar_tsync_edge_timing: event ready without an event");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_take_i |-> ev_ready_o)
  else $error("cedar_tsync_edge_timing: event taken before its period was ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) overdue_o |-> ref_valid_o)
  else $error("cedar_tsync_edge_timing: overdue without a reference");
  // A generated pulse takes the expected time as its reference, once that is complete.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pe_valid_i && pe_class_i == CLASS_MISSING |-> deadline_valid_q &&
                   pe_run_time_i == expected_time_q)
  else $error("cedar_tsync_edge_timing: generated pulse not at the expected time");

endmodule
