// cedar_record_merge: per-datapath record FIFOs and their merge into one record stream in
// emission order (sample period, then channel), one record per cycle, into the staging
// buffer. Drops whole records at a full merge FIFO and at a full staging buffer, counts the
// drops since the last accepted record, flags the next accepted record and queues its count
// in the gap FIFO for the block writer.
module cedar_record_merge #(
    parameter cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT,
    localparam int unsigned NDP = (int'(CFG.channels) + cedar_pkg::SLOTS_PER_DP - 1) /
        cedar_pkg::SLOTS_PER_DP
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Datapath outputs, all in step.
    input  logic                                            dp_rec_valid_i[NDP],
    input  cedar_pkg::record_t                              dp_rec_i      [NDP],
    input  logic               [     cedar_pkg::SLOT_W-1:0] slot_i,
    input  logic                                            tick_i,
    // Staging buffer write side.
    output logic                                            stg_wr_valid_o,
    output cedar_pkg::record_t                              stg_wr_data_o,
    input  logic                                            stg_full_i,
    // Gap FIFO read side, popped by the block writer.
    input  logic                                            gap_pop_i,
    output logic               [cedar_pkg::GAP_COUNT_W-1:0] gap_count_o,
    output logic                                            gap_empty_o,
    // Status.
    output logic               [                       2:0] drop_inc_o,
    output logic                                            empty_o
);

  localparam int unsigned DEPTH = int'(CFG.merge_fifo_depth);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned DP_W = (NDP > 1) ? $clog2(NDP) : 1;
  localparam int unsigned SLOTS = cedar_pkg::SLOTS_PER_DP;
  localparam int unsigned GAP_W = cedar_pkg::GAP_COUNT_W;
  // Gap FIFO size from the specification (record merge).
  localparam int unsigned GAP_DEPTH = 8;
  localparam int unsigned GAP_PTR_W = $clog2(GAP_DEPTH);
  // Records of one period per datapath: one per slot.
  localparam int unsigned PCNT_W = $clog2(SLOTS + 1);
  // Completed periods still holding records. The merge forwards one record every cycle while
  // a completed period holds one, and forwards in period order, so the oldest waiting period
  // is drained within NDP*DEPTH cycles of its completion; at most NDP*DEPTH/SLOTS further
  // periods complete meanwhile. The oldest sits in the active register, the rest queue here.
  localparam int unsigned QUEUE_NEED = (NDP * DEPTH + SLOTS - 1) / SLOTS + 1;
  localparam int unsigned QUEUE_DEPTH = 1 << $clog2(QUEUE_NEED);
  localparam int unsigned QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned SLOT_W = cedar_pkg::SLOT_W;
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);

  if (int'(CFG.channels) < 1 || int'(CFG.channels) > cedar_pkg::MAX_CHANNELS) begin : gen_ch_check
    $error("cedar_record_merge: channels must be 1..16");
  end
  // In a period with a record on every channel, a datapath above the first holds all four of
  // its records before the first of them can leave: a shallower FIFO would drop them.
  if (!(DEPTH == 4 || DEPTH == 8)) begin : gen_depth_check
    $error("cedar_record_merge: merge_fifo_depth must be 4 or 8");
  end

  typedef logic [NDP-1:0][PCNT_W-1:0] period_count_t;

  // ---------------------------------------------------------------------------------------
  // Per-datapath FIFOs
  // ---------------------------------------------------------------------------------------
  cedar_pkg::record_t             fifo_data_q  [NDP] [DEPTH];
  logic               [PTR_W-1:0] fifo_wr_ptr_q[NDP];
  logic               [PTR_W-1:0] fifo_rd_ptr_q[NDP];
  logic               [CNT_W-1:0] fifo_count_q [NDP];
  logic                           fifo_full    [NDP];
  logic                           fifo_push    [NDP];
  logic                           fifo_drop    [NDP];
  logic                           fifo_pop     [NDP];

  for (genvar dp = 0; dp < NDP; dp++) begin : gen_fifo
    assign fifo_full[dp] = (fifo_count_q[dp] == CNT_W'(DEPTH));
    // A record arriving at a full FIFO is dropped, even if the FIFO is popped this cycle.
    assign fifo_push[dp] = dp_rec_valid_i[dp] && !fifo_full[dp];
    assign fifo_drop[dp] = dp_rec_valid_i[dp] && fifo_full[dp];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fifo_wr_ptr_q[dp] <= '0;
        fifo_rd_ptr_q[dp] <= '0;
        fifo_count_q[dp]  <= '0;
      end else begin
        if (fifo_push[dp]) begin
          fifo_wr_ptr_q[dp] <= fifo_wr_ptr_q[dp] + PTR_W'(1);
        end
        if (fifo_pop[dp]) begin
          fifo_rd_ptr_q[dp] <= fifo_rd_ptr_q[dp] + PTR_W'(1);
        end
        if (fifo_push[dp] && !fifo_pop[dp]) begin
          fifo_count_q[dp] <= fifo_count_q[dp] + CNT_W'(1);
        end else if (!fifo_push[dp] && fifo_pop[dp]) begin
          fifo_count_q[dp] <= fifo_count_q[dp] - CNT_W'(1);
        end
      end
    end

    // Record data carries no control: not reset; a slot is read only after it is written.
    always_ff @(posedge clk_i) begin
      if (fifo_push[dp]) begin
        fifo_data_q[dp][fifo_wr_ptr_q[dp]] <= dp_rec_i[dp];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Period descriptors: records each datapath accepted in one sample period
  // ---------------------------------------------------------------------------------------
  logic          period_end;
  period_count_t build_count_q;
  period_count_t build_count_d;
  period_count_t closing_count;
  logic          closing_any;

  // The period's last slot leaves the datapaths this cycle: its records are complete.
  assign period_end = tick_i && (slot_i == LAST_SLOT);

  always_comb begin
    closing_any = 1'b0;
    for (int dp = 0; dp < NDP; dp++) begin
      closing_count[dp] = build_count_q[dp] + PCNT_W'(fifo_push[dp]);
      closing_any       = closing_any || (closing_count[dp] != '0);
      build_count_d[dp] = period_end ? '0 : closing_count[dp];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_count_q <= '0;
    end else begin
      build_count_q <= build_count_d;
    end
  end

  // The active descriptor is the oldest completed period with records left; the queue holds
  // the later ones. A completed period goes straight to the active register when nothing
  // older waits.
  period_count_t              active_q;
  period_count_t              queue_q        [QUEUE_DEPTH];
  logic          [QPTR_W-1:0] queue_wr_ptr_q;
  logic          [QPTR_W-1:0] queue_rd_ptr_q;
  logic          [  QPTR_W:0] queue_count_q;
  logic                       queue_empty;
  logic                       queue_push;
  logic                       queue_pop;
  logic                       descr_push;

  assign queue_empty = (queue_count_q == '0);
  assign descr_push  = period_end && closing_any;

  // Selection: the lowest datapath with records left in the active period.
  logic                     active_any;
  logic          [DP_W-1:0] sel_dp;
  logic                     active_last;
  period_count_t            active_after;

  always_comb begin
    active_any = 1'b0;
    sel_dp     = '0;
    for (int dp = NDP - 1; dp >= 0; dp--) begin
      if (active_q[dp] != '0) begin
        active_any = 1'b1;
        sel_dp     = DP_W'(dp);
      end
    end
    active_last = 1'b1;
    for (int dp = 0; dp < NDP; dp++) begin
      active_after[dp] = active_q[dp];
      if (active_any && sel_dp == DP_W'(dp)) begin
        active_after[dp] = active_q[dp] - PCNT_W'(1);
      end
      if (active_after[dp] != '0) begin
        active_last = 1'b0;
      end
    end
  end

  for (genvar dp = 0; dp < NDP; dp++) begin : gen_pop
    assign fifo_pop[dp] = active_any && (sel_dp == DP_W'(dp));
  end

  // Refill the active register when it empties this cycle.
  logic active_refill;
  assign active_refill = !active_any || active_last;
  assign queue_pop = active_refill && !queue_empty;
  assign queue_push = descr_push && !(active_refill && queue_empty);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= '0;
      queue_wr_ptr_q <= '0;
      queue_rd_ptr_q <= '0;
      queue_count_q  <= '0;
    end else begin
      if (queue_pop) begin
        active_q <= queue_q[queue_rd_ptr_q];
      end else if (active_refill && descr_push) begin
        active_q <= closing_count;
      end else begin
        active_q <= active_after;
      end
      if (queue_push) begin
        queue_wr_ptr_q <= queue_wr_ptr_q + QPTR_W'(1);
      end
      if (queue_pop) begin
        queue_rd_ptr_q <= queue_rd_ptr_q + QPTR_W'(1);
      end
      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + (QPTR_W + 1)'(1);
      end else if (!queue_push && queue_pop) begin
        queue_count_q <= queue_count_q - (QPTR_W + 1)'(1);
      end
    end
  end

  // Descriptor counts steer the FIFO reads: control state, reset like the pointers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        queue_q[entry] <= '0;
      end
    end else if (queue_push) begin
      queue_q[queue_wr_ptr_q] <= closing_count;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output register, staging drop, gap accounting
  // ---------------------------------------------------------------------------------------
  logic               out_valid_q;
  cedar_pkg::record_t out_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_rec_q   <= '0;
    end else begin
      out_valid_q <= active_any;
      if (active_any) begin
        out_rec_q <= fifo_data_q[sel_dp][fifo_rd_ptr_q[sel_dp]];
      end
    end
  end

  logic [GAP_W-1:0] pending_gap_q;
  logic             gap_flag;
  logic             gap_fifo_full;
  logic             stg_accept;
  logic             stg_drop;
  logic             gap_push;

  assign gap_flag   = (pending_gap_q != '0);
  // A gap-flagged record with no room for its count in the gap FIFO is dropped as well.
  assign stg_accept = out_valid_q && !stg_full_i && !(gap_flag && gap_fifo_full);
  assign stg_drop   = out_valid_q && !stg_accept;
  assign gap_push   = stg_accept && gap_flag;

  always_comb begin
    stg_wr_data_o = out_rec_q;
    stg_wr_data_o.flags[cedar_pkg::FLAG_GAP] = gap_flag;
  end
  assign stg_wr_valid_o = stg_accept;

  // Drops of this cycle: one per merge FIFO plus the staging drop point.
  logic [2:0] fifo_drops;
  always_comb begin
    fifo_drops = '0;
    for (int dp = 0; dp < NDP; dp++) begin
      fifo_drops = fifo_drops + 3'(fifo_drop[dp]);
    end
  end
  assign drop_inc_o = fifo_drops + 3'(stg_drop);

  // Drops in the cycle a record is accepted count towards the next accepted record.
  logic [GAP_W:0] gap_base;
  logic [GAP_W:0] gap_sum;
  assign gap_base = stg_accept ? '0 : {1'b0, pending_gap_q};
  assign gap_sum  = gap_base + (GAP_W + 1)'(drop_inc_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_gap_q <= '0;
    end else begin
      pending_gap_q <= gap_sum[GAP_W] ? '1 : gap_sum[GAP_W-1:0];
    end
  end

  // Gap FIFO (flops).
  logic [    GAP_W-1:0] gap_data_q   [GAP_DEPTH];
  logic [GAP_PTR_W-1:0] gap_wr_ptr_q;
  logic [GAP_PTR_W-1:0] gap_rd_ptr_q;
  logic [  GAP_PTR_W:0] gap_count_q;
  logic                 gap_pop;

  assign gap_fifo_full = (gap_count_q == (GAP_PTR_W + 1)'(GAP_DEPTH));
  assign gap_empty_o   = (gap_count_q == '0);
  assign gap_pop       = gap_pop_i && !gap_empty_o;
  assign gap_count_o   = gap_data_q[gap_rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_wr_ptr_q <= '0;
      gap_rd_ptr_q <= '0;
      gap_count_q  <= '0;
      for (int entry = 0; entry < GAP_DEPTH; entry++) begin
        gap_data_q[entry] <= '0;
      end
    end else begin
      if (gap_push) begin
        gap_data_q[gap_wr_ptr_q] <= pending_gap_q;
        gap_wr_ptr_q <= gap_wr_ptr_q + GAP_PTR_W'(1);
      end
      if (gap_pop) begin
        gap_rd_ptr_q <= gap_rd_ptr_q + GAP_PTR_W'(1);
      end
      if (gap_push && !gap_pop) begin
        gap_count_q <= gap_count_q + (GAP_PTR_W + 1)'(1);
      end else if (!gap_push && gap_pop) begin
        gap_count_q <= gap_count_q - (GAP_PTR_W + 1)'(1);
      end
    end
  end

  always_comb begin
    empty_o = !out_valid_q;
    for (int dp = 0; dp < NDP; dp++) begin
      empty_o = empty_o && (fifo_count_q[dp] == '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  for (genvar dp = 0; dp < NDP; dp++) begin : gen_fifo_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(fifo_push[dp] && fifo_full[dp]))
    else $error("cedar_record_merge: merge FIFO %0d written while full", dp);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(fifo_pop[dp] && fifo_count_q[dp] == '0))
    else $error("cedar_record_merge: merge FIFO %0d read while empty", dp);
    assert property (@(posedge clk_i) disable iff (!rst_ni) dp_rec_valid_i[dp] |-> tick_i)
    else $error("cedar_record_merge: record without a slot tick");
    // The active period's records are in the FIFO.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(active_q[dp]) <= 32'(fifo_count_q[dp]))
    else $error("cedar_record_merge: active period counts a record FIFO %0d lacks", dp);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(queue_push && queue_count_q ==
                                                            (QPTR_W + 1)'(QUEUE_DEPTH)))
  else $error("cedar_record_merge: period queue written while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(gap_push && gap_fifo_full))
  else $error("cedar_record_merge: gap FIFO written while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(gap_pop_i && gap_empty_o))
  else $error("cedar_record_merge: gap FIFO read while empty");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stg_wr_valid_o && stg_full_i))
  else $error("cedar_record_merge: staging written while full");
  // Slots advance 0, 1, 2, 3 on consecutive ticks.
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_i && $past(
      tick_i
  ) && $past(
      rst_ni
  ) |-> slot_i == $past(
      slot_i
  ) + cedar_pkg::SLOT_W'(1))
  else $error("cedar_record_merge: slot sequence broken");

  // Drop accounting, from shadow totals kept only for these checks: every record that arrives
  // is held, accepted into staging or counted as dropped, exactly once; and every drop is in
  // a gap count pushed to the gap FIFO or still pending (until pending_gap saturates).
  logic [31:0] chk_arrived_q;
  logic [31:0] chk_accepted_q;
  logic [31:0] chk_dropped_q;
  logic [31:0] chk_gap_pushed_q;
  logic        chk_gap_sat_q;
  logic [31:0] chk_arrivals;
  logic [31:0] chk_held;

  always_comb begin
    chk_arrivals = '0;
    chk_held     = 32'(out_valid_q);
    for (int dp = 0; dp < NDP; dp++) begin
      chk_arrivals = chk_arrivals + 32'(dp_rec_valid_i[dp]);
      chk_held     = chk_held + 32'(fifo_count_q[dp]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_arrived_q    <= '0;
      chk_accepted_q   <= '0;
      chk_dropped_q    <= '0;
      chk_gap_pushed_q <= '0;
      chk_gap_sat_q    <= 1'b0;
    end else begin
      chk_arrived_q  <= chk_arrived_q + chk_arrivals;
      chk_accepted_q <= chk_accepted_q + 32'(stg_accept);
      chk_dropped_q  <= chk_dropped_q + 32'(drop_inc_o);
      if (gap_push) begin
        chk_gap_pushed_q <= chk_gap_pushed_q + 32'(pending_gap_q);
      end
      if (gap_sum[GAP_W]) begin
        chk_gap_sat_q <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_arrived_q == chk_accepted_q + chk_dropped_q + chk_held)
  else $error("cedar_record_merge: a record was lost or counted twice");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_gap_sat_q || chk_dropped_q == chk_gap_pushed_q + 32'(pending_gap_q))
  else $error("cedar_record_merge: a drop is missing from the gap counts");

  // Emission order: a shadow of every FIFO entry's period number and slot, kept only for this
  // check, shows the forwarded sequence strictly increasing in (period, datapath, slot).
  logic [31:0] chk_period_q;
  logic [31:0] chk_period_fifo_q[NDP][DEPTH];
  logic [SLOT_W-1:0] chk_slot_fifo_q[NDP][DEPTH];
  logic [31:0] chk_out_period_q;
  logic [31:0] chk_out_key_q;
  logic chk_out_seen_q;
  logic [31:0] chk_sel_period;
  logic [31:0] chk_sel_key;

  assign chk_sel_period = chk_period_fifo_q[sel_dp][fifo_rd_ptr_q[sel_dp]];
  assign chk_sel_key = 32'(sel_dp) * SLOTS + 32'(chk_slot_fifo_q[sel_dp][fifo_rd_ptr_q[sel_dp]]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_period_q     <= '0;
      chk_out_period_q <= '0;
      chk_out_key_q    <= '0;
      chk_out_seen_q   <= 1'b0;
    end else begin
      if (period_end) begin
        chk_period_q <= chk_period_q + 32'd1;
      end
      if (active_any) begin
        chk_out_period_q <= chk_sel_period;
        chk_out_key_q    <= chk_sel_key;
        chk_out_seen_q   <= 1'b1;
      end
    end
  end

  for (genvar dp = 0; dp < NDP; dp++) begin : gen_chk_shadow
    always_ff @(posedge clk_i) begin
      if (fifo_push[dp]) begin
        chk_period_fifo_q[dp][fifo_wr_ptr_q[dp]] <= chk_period_q;
        chk_slot_fifo_q[dp][fifo_wr_ptr_q[dp]]   <= slot_i;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_any && chk_out_seen_q |->
                   (chk_sel_period > chk_out_period_q) ||
                   (chk_sel_period == chk_out_period_q && chk_sel_key > chk_out_key_q))
  else $error("cedar_record_merge: records forwarded out of emission order");
  // Only records of completed periods are forwarded.
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_any |->
                   chk_sel_period != chk_period_q)
  else $error("cedar_record_merge: record forwarded before its period completed");

  // A record accepted into staging carries the gap flag exactly when drops were counted since
  // the previous accepted record (drops in the cycle of an accepted record count towards the
  // next one).
  logic chk_drop_since_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_drop_since_q <= 1'b0;
    end else begin
      chk_drop_since_q <= (chk_drop_since_q && !stg_wr_valid_o) || drop_inc_o != '0;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stg_wr_valid_o |-> stg_wr_data_o.flags[cedar_pkg::FLAG_GAP] == chk_drop_since_q)
  else $error("cedar_record_merge: gap flag does not mark the first record after drops");

endmodule
