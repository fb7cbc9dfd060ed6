// tb_arbiter: unit test of cedar_mem_arbiter with two, four and six random masters (+masters=N,
// 2 by default), each arbiter in an arb_bench with its own SRAM model and reference. Only the
// selected bench gets the clock.
module tb_arbiter;
  logic clk;
  int unsigned masters_selected;
  logic clk_two;
  logic clk_four;
  logic clk_six;

  initial begin
    if (!$value$plusargs("masters=%d", masters_selected)) masters_selected = 2;
    if (masters_selected != 2 && masters_selected != 4 && masters_selected != 6)
      $fatal(1, "tb_arbiter: +masters=%0d, the bench has 2, 4 and 6", masters_selected);
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  assign clk_two  = masters_selected == 2 ? clk : 1'b0;
  assign clk_four = masters_selected == 4 ? clk : 1'b0;
  assign clk_six  = masters_selected == 6 ? clk : 1'b0;

  // cedar_daq's own two masters, with fewer reads outstanding than the limit.
  arb_bench #(
      .MASTERS  (2),
      .MAX_READS(3)
  ) u_two (
      .clk(clk_two)
  );

  arb_bench #(
      .MASTERS  (4),
      .MAX_READS(2)
  ) u_four (
      .clk(clk_four)
  );

  // Six masters, the largest read limit.
  arb_bench #(
      .MASTERS  (6),
      .MAX_READS(cedar_pkg::MAX_READS_LIMIT)
  ) u_six (
      .clk(clk_six)
  );
endmodule
