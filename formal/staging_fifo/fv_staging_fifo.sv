// fv_staging_fifo: formal harness of the staging FIFO's occupancy. Free writes and pops, even
// while full or empty (the FIFO must ignore those), reset at any time; an independent count
// of the records taken and popped.
`default_nettype none

module fv_staging_fifo
  import cedar_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                wr_valid_i,
    input logic [RECORD_W-1:0] wr_data_i,
    input logic                rd_pop_i
);

  localparam int unsigned DEPTH = 128;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  logic                full;
  logic                empty;
  logic [ LEVEL_W-1:0] level;
  logic                rd_valid;
  logic [RECORD_W-1:0] rd_data;

  fv_staging_fifo_dut u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_data_i (wr_data_i),
      .full_o    (full),
      .empty_o   (empty),
      .level_o   (level),
      .rd_valid_o(rd_valid),
      .rd_data_o (rd_data),
      .rd_pop_i  (rd_pop_i)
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

  // A record is stored when written while not full and leaves when popped while the head is
  // valid; the count is one wider than the level, so an overflow would show.
  logic [LEVEL_W:0] count_q;
  logic             stored;
  logic             popped;
  assign stored = wr_valid_i && !full;
  assign popped = rd_pop_i && rd_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + (LEVEL_W + 1)'(stored) - (LEVEL_W + 1)'(popped);
    end
  end

  always_comb begin
    if (rst_ni) begin
      // Level and flags agree with the records held; never more than the depth.
      assert (count_q <= (LEVEL_W + 1)'(DEPTH));
      assert ((LEVEL_W + 1)'(level) == count_q);
      assert (full == (count_q == (LEVEL_W + 1)'(DEPTH)));
      assert (empty == (count_q == '0));
      // The head is valid exactly while a record is held, so a pop never finds it empty.
      assert (rd_valid == (count_q != '0));
    end
  end

endmodule

`default_nettype wire
