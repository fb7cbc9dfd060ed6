// cedar_wave_ctrl: trigger decision and ring control. Writes each row into the live ring,
// resolves the trigger sources of the row, accepts or loses the candidate, places the window,
// freezes the ring after the window's last row and hands the live role to the other ring;
// hands frozen rings to the readout in the order they froze.
module cedar_wave_ctrl #(
    parameter  cedar_wave_pkg::wave_cfg_t CFG      = cedar_wave_pkg::WAVE_CFG_DEFAULT,
    localparam int unsigned               CHANNELS = int'(CFG.channels)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    // Row pipeline and the row's latched inputs.
    input  logic                                                         cycle1_i,
    input  logic                                                         cycle2_i,
    input  logic                                                         cycle3_i,
    input  cedar_wave_pkg::settings_t                                    settings_i,
    input  logic                                                         ext_i,
    input  logic                        [                  CHANNELS-1:0] self_fire_i,
    input  logic                                                         sw_trig_i,
    input  cedar_pkg::timestamp_t                                        row_ts_i,
    input  cedar_pkg::timestamp_t                                        ext_ts_i,
    // Row write into the live ring (cycle 1).
    output logic                                                         wr_en_o,
    output logic                                                         wr_ring_o,
    output logic                        [cedar_wave_pkg::ROW_ADDR_W-1:0] wr_addr_o,
    // Readout: start of a frozen ring's window, the ring being read, its end.
    output logic                                                         rd_start_o,
    output cedar_wave_pkg::window_t                                      rd_window_o,
    output logic                                                         rd_ring_o,
    input  logic                                                         rd_done_i,
    // Status and counter events.
    output cedar_wave_pkg::ring_state_e                                  ring_state_o[2],
    output logic                                                         armed_o,
    output logic                                                         accept_o,
    output logic                        [                           1:0] lost_o,
    output logic                                                         short_o,
    output logic                                                         dead_o
);

  import cedar_wave_pkg::*;

  localparam int unsigned MAXCH = cedar_pkg::MAX_CHANNELS;
  localparam logic [MAXCH-1:0] PRESENT = MAXCH'((32'd1 << CHANNELS) - 1);
  localparam logic [LIVE_CNT_W-1:0] LIVE_FULL = LIVE_CNT_W'(RING_ROWS);
  localparam logic [LOST_COUNT_W-1:0] LOST_MAX = '1;

  // ---------------------------------------------------------------------------------------
  // Ring states
  // ---------------------------------------------------------------------------------------
  ring_state_e ring_q     [2];
  logic        live_any;
  logic        live_idx;
  logic        read_any;
  logic        read_idx;
  logic        frozen_any;
  logic        frozen_idx;

  assign live_any   = (ring_q[0] == RING_LIVE) || (ring_q[1] == RING_LIVE);
  assign live_idx   = (ring_q[1] == RING_LIVE);
  assign read_any   = (ring_q[0] == RING_READ) || (ring_q[1] == RING_READ);
  assign read_idx   = (ring_q[1] == RING_READ);
  assign frozen_any = (ring_q[0] == RING_FROZEN) || (ring_q[1] == RING_FROZEN);
  assign frozen_idx = (ring_q[1] == RING_FROZEN);

  // Rows written into the live ring since it went live (saturating) and the next address.
  logic    [  LIVE_CNT_W-1:0] live_count_q;
  logic    [  ROW_ADDR_W-1:0] wr_addr_q;
  // Window being captured in the live ring.
  logic                       armed_q;
  logic    [       WIN_W-1:0] post_left_q;
  // Descriptors of the windows in each ring.
  window_t                    win_q        [2];
  logic    [            31:0] trig_num_q;
  logic    [LOST_COUNT_W-1:0] lost_since_q;
  logic                       sw_pend_q;

  assign wr_en_o   = cycle1_i && live_any;
  assign wr_ring_o = live_idx;
  assign wr_addr_o = wr_addr_q;

  // ---------------------------------------------------------------------------------------
  // Resolution (cycle 2): the candidate of the row and its placement, from registers
  // ---------------------------------------------------------------------------------------
  logic        [     MAXCH-1:0] self_hits;
  logic                         int_self;
  logic                         int_sw;
  logic                         ext_hit;
  logic                         take_ext;
  logic                         cand;
  logic        [     SRC_W-1:0] sources;
  logic                         extra_lost;
  logic        [ LATENCY_W-1:0] delay;
  logic        [LIVE_CNT_W-1:0] avail;
  logic                         in_ring;
  logic                         avail_short;
  logic signed [     WIN_W+1:0] remain;

  always_comb begin
    self_hits = '0;
    if (settings_i.enables[CTRL_SELF_EN]) begin
      self_hits[CHANNELS-1:0] = self_fire_i & settings_i.self_mask[CHANNELS-1:0];
    end
    int_self = (self_hits != '0);
    int_sw   = sw_pend_q;
    ext_hit  = ext_i && settings_i.enables[CTRL_EXT_EN];
    // With L = 0 every source names row n: one trigger. Otherwise the external one names the
    // earlier row and is taken; an internal one beside it is lost.
    take_ext = ext_hit && (settings_i.latency != '0);
    cand     = ext_hit || int_self || int_sw;
    sources  = '0;
    if (take_ext) begin
      sources[SRC_EXT] = 1'b1;
      self_hits        = '0;
    end else begin
      sources[SRC_EXT]  = ext_hit;
      sources[SRC_SW]   = int_sw;
      sources[SRC_SELF] = int_self;
    end
    extra_lost  = take_ext && (int_self || int_sw);
    delay       = take_ext ? settings_i.latency : '0;
    in_ring     = live_count_q > LIVE_CNT_W'(delay);
    avail       = live_count_q - LIVE_CNT_W'(1) - LIVE_CNT_W'(delay);
    avail_short = avail < LIVE_CNT_W'(settings_i.pre);
    remain      = $signed({2'b00, settings_i.post}) - (WIN_W + 2)'(1) - (WIN_W + 2)'(delay);
  end

  logic                  cand_q;
  logic                  take_ext_q;
  logic [     SRC_W-1:0] sources_q;
  logic [     MAXCH-1:0] self_hits_q;
  logic                  extra_lost_q;
  logic                  in_ring_q;
  logic [     PRE_W-1:0] pre_a_q;
  logic                  short_q;
  logic                  freeze_now_q;
  logic [     WIN_W-1:0] remain_q;
  logic [ROW_ADDR_W-1:0] addr_t_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q       <= 1'b0;
      take_ext_q   <= 1'b0;
      sources_q    <= '0;
      self_hits_q  <= '0;
      extra_lost_q <= 1'b0;
      in_ring_q    <= 1'b0;
      pre_a_q      <= '0;
      short_q      <= 1'b0;
      freeze_now_q <= 1'b0;
      remain_q     <= '0;
      addr_t_q     <= '0;
    end else if (cycle2_i) begin
      cand_q       <= cand;
      take_ext_q   <= take_ext;
      sources_q    <= sources;
      self_hits_q  <= self_hits;
      extra_lost_q <= extra_lost;
      in_ring_q    <= in_ring;
      // avail is at most 255 whenever the row is in the ring.
      pre_a_q      <= avail_short ? avail[PRE_W-1:0] : settings_i.pre;
      short_q      <= avail_short;
      freeze_now_q <= (remain <= 0);
      remain_q     <= remain[WIN_W-1:0];
      // Address of row n is the one just written; the trigger row is delay rows before it.
      addr_t_q     <= wr_addr_q - ROW_ADDR_W'(1) - ROW_ADDR_W'(delay);
    end
  end

  // Software triggers wait for the next resolution; one written in that cycle waits for the
  // row after.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_pend_q <= 1'b0;
    end else begin
      sw_pend_q <= sw_trig_i || (sw_pend_q && !cycle2_i);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Decision (cycle 3)
  // ---------------------------------------------------------------------------------------
  logic       can_accept;
  logic       accept;
  logic [1:0] lost_now;
  logic       post_done;
  logic       freeze;

  assign can_accept = live_any && !armed_q;
  assign accept     = cycle3_i && cand_q && can_accept && in_ring_q;
  assign lost_now   = cycle3_i ? 2'(cand_q && !accept) + 2'(extra_lost_q) : 2'd0;
  assign post_done  = cycle3_i && armed_q && (post_left_q == WIN_W'(1));
  assign freeze     = post_done || (accept && freeze_now_q);

  // Next ring states: a finished readout frees its ring, a freeze freezes the live one, a
  // frozen ring starts its readout when none is being read, and a free ring goes live when
  // no ring is live.
  ring_state_e ring_d  [2];
  logic        go_live;
  logic        start;

  always_comb begin
    ring_d[0] = ring_q[0];
    ring_d[1] = ring_q[1];
    go_live   = 1'b0;
    start     = 1'b0;
    if (rd_done_i) begin
      ring_d[read_idx] = RING_FREE;
    end
    if (freeze) begin
      ring_d[live_idx] = RING_FROZEN;
    end
    if (frozen_any && !read_any) begin
      ring_d[frozen_idx] = RING_READ;
      start              = 1'b1;
    end
    if (ring_d[0] != RING_LIVE && ring_d[1] != RING_LIVE) begin
      if (ring_d[0] == RING_FREE) begin
        ring_d[0] = RING_LIVE;
        go_live   = 1'b1;
      end else if (ring_d[1] == RING_FREE) begin
        ring_d[1] = RING_LIVE;
        go_live   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q[0]    <= RING_LIVE;
      ring_q[1]    <= RING_FREE;
      live_count_q <= '0;
      wr_addr_q    <= '0;
      armed_q      <= 1'b0;
      post_left_q  <= '0;
      trig_num_q   <= '0;
      lost_since_q <= '0;
    end else begin
      ring_q[0] <= ring_d[0];
      ring_q[1] <= ring_d[1];
      // A ring that freezes is no longer written; the next live ring starts empty at 0.
      if (go_live || freeze) begin
        live_count_q <= '0;
        wr_addr_q    <= '0;
      end else if (wr_en_o) begin
        wr_addr_q <= wr_addr_q + ROW_ADDR_W'(1);
        if (live_count_q != LIVE_FULL) begin
          live_count_q <= live_count_q + LIVE_CNT_W'(1);
        end
      end
      if (freeze) begin
        armed_q <= 1'b0;
      end else if (accept) begin
        armed_q     <= 1'b1;
        post_left_q <= remain_q;
      end else if (cycle3_i && armed_q) begin
        post_left_q <= post_left_q - WIN_W'(1);
      end
      if (accept) begin
        trig_num_q   <= trig_num_q + 32'd1;
        lost_since_q <= LOST_COUNT_W'(extra_lost_q);
      end else if (lost_now != '0) begin
        if (lost_since_q > LOST_MAX - LOST_COUNT_W'(lost_now)) begin
          lost_since_q <= LOST_MAX;
        end else begin
          lost_since_q <= lost_since_q + LOST_COUNT_W'(lost_now);
        end
      end
    end
  end

  // The descriptor of an accepted window goes with the live ring.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q[0] <= '0;
      win_q[1] <= '0;
    end else if (accept) begin
      win_q[live_idx].start_addr <= addr_t_q - pre_a_q;
      win_q[live_idx].pre_rows   <= pre_a_q;
      win_q[live_idx].rows       <= WIN_W'(pre_a_q) + settings_i.post;
      win_q[live_idx].trig_ts    <= take_ext_q ? ext_ts_i : row_ts_i;
      win_q[live_idx].trig_num   <= trig_num_q;
      win_q[live_idx].sources    <= sources_q;
      win_q[live_idx].self_hits  <= self_hits_q;
      win_q[live_idx].lost_count <= lost_since_q;
      win_q[live_idx].short_pre  <= short_q;
      win_q[live_idx].chan_mask  <= settings_i.chan_mask & PRESENT;
    end
  end

  assign rd_start_o      = start;
  assign rd_window_o     = win_q[frozen_idx];
  assign rd_ring_o       = read_idx;
  assign ring_state_o[0] = ring_q[0];
  assign ring_state_o[1] = ring_q[1];
  assign armed_o         = armed_q;
  assign accept_o        = accept;
  assign lost_o          = lost_now;
  assign short_o         = accept && short_q;
  assign dead_o          = cycle3_i && !can_accept;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(ring_q[0] == RING_LIVE && ring_q[1] == RING_LIVE))
  else $error("cedar_wave_ctrl: two live rings");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(ring_q[0] == RING_READ && ring_q[1] == RING_READ))
  else $error("cedar_wave_ctrl: two rings being read");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(ring_q[0] == RING_FREE && ring_q[1] == RING_FREE))
  else $error("cedar_wave_ctrl: both rings free");
  // No ring stays free while no ring is live.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !live_any |-> ring_q[0] != RING_FREE && ring_q[1] != RING_FREE)
  else $error("cedar_wave_ctrl: a free ring is not made live");
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> live_any)
  else $error("cedar_wave_ctrl: window armed without a live ring");
  assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q |-> post_left_q != '0)
  else $error("cedar_wave_ctrl: armed window with no rows left");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_done_i |-> read_any)
  else $error("cedar_wave_ctrl: readout done with no ring being read");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !live_any |-> live_count_q == '0)
  else $error("cedar_wave_ctrl: live count kept without a live ring");
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_count_q <= LIVE_FULL)
  else $error("cedar_wave_ctrl: live count beyond the ring");
  // A frozen window's rows: 1..256, P_a of them before the trigger row.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start |-> rd_window_o.rows != '0 && rd_window_o.rows <= WIN_MAX &&
                   WIN_W'(rd_window_o.pre_rows) < rd_window_o.rows)
  else $error("cedar_wave_ctrl: window rows out of range");
  // The resolution and the decision of a row are cycles 2 and 3; the row is written in 1.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cycle1_i && (cycle2_i || cycle3_i)))
  else $error("cedar_wave_ctrl: row pipeline cycles overlap");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cycle2_i || cycle3_i |-> settings_i.post == settings_i.win - WIN_W'(settings_i.pre) &&
                   settings_i.win != '0 && settings_i.win <= WIN_MAX &&
                   WIN_W'(settings_i.pre) < settings_i.win)
  else $error("cedar_wave_ctrl: window settings out of range");

endmodule
