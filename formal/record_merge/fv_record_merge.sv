// fv_record_merge: formal harness of the record merge's staging writes and gap flags. Free
// records on the datapaths' slot schedule, free staging-full flag and gap-FIFO pops (only when
// not empty), reset at any time.
`default_nettype none

module fv_record_merge
  import cedar_pkg::*;
#(
    localparam int unsigned NDP = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic    [   NDP-1:0] dp_rec_valid_i,
    input record_t [   NDP-1:0] dp_rec_i,
    input logic    [SLOT_W-1:0] slot_i,
    input logic                 tick_i,
    input logic                 stg_full_i,
    input logic                 gap_pop_i
);

  logic                      stg_wr_valid;
  record_t                   stg_wr_data;
  logic    [GAP_COUNT_W-1:0] gap_count;
  logic                      gap_empty;
  logic    [            2:0] drop_inc;
  logic                      empty;

  fv_record_merge_dut u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dp_rec_valid_i(dp_rec_valid_i),
      .dp_rec_i      (dp_rec_i),
      .slot_i        (slot_i),
      .tick_i        (tick_i),
      .stg_wr_valid_o(stg_wr_valid),
      .stg_wr_data_o (stg_wr_data),
      .stg_full_i    (stg_full_i),
      .gap_pop_i     (gap_pop_i),
      .gap_count_o   (gap_count),
      .gap_empty_o   (gap_empty),
      .drop_inc_o    (drop_inc),
      .empty_o       (empty)
  );

  // Reset in the first cycle; later resets may come at any time.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // The datapaths' schedule: once ticking, a tick every cycle with slots 0, 1, 2, 3 in turn;
  // records only with a tick. The block writer pops a gap count only when one is queued.
  logic              ticking_q;
  logic [SLOT_W-1:0] slot_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticking_q <= 1'b0;
      slot_q    <= '0;
    end else begin
      ticking_q <= ticking_q || tick_i;
      slot_q    <= slot_i;
    end
  end
  always_comb begin
    if (rst_ni) begin
      if (ticking_q) begin
        assume (tick_i && slot_i == slot_q + SLOT_W'(1));
      end else if (tick_i) begin
        assume (slot_i == '0);
      end
      for (int dp = 0; dp < NDP; dp++) begin
        if (dp_rec_valid_i[dp]) begin
          assume (tick_i);
        end
      end
      if (gap_empty) begin
        assume (!gap_pop_i);
      end
    end
  end

  // Whether a drop was counted since the last record accepted into staging; drops in the
  // cycle of an accepted record count towards the next one.
  logic drop_since_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_since_q <= 1'b0;
    end else begin
      drop_since_q <= (drop_since_q && !stg_wr_valid) || drop_inc != '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Staging is never written while full: a record forwarded then is dropped and counted.
      assert (!(stg_wr_valid && stg_full_i));
      // An accepted record carries the gap flag exactly when drops came before it.
      assert (!stg_wr_valid || stg_wr_data.flags[FLAG_GAP] == drop_since_q);
    end
  end

endmodule

`default_nettype wire
