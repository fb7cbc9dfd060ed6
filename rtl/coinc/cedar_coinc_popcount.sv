// cedar_coinc_popcount: population count of 16 bits in two stages. The first registers the
// counts of four 4-bit groups; the second, the sum of the groups, is left combinational for
// the user to register with what it compares.
module cedar_coinc_popcount #(
    localparam int unsigned WIDTH   = 16,
    localparam int unsigned GROUPS  = 4,
    localparam int unsigned GROUP_W = 3,   // 0..4 set bits of a group
    localparam int unsigned COUNT_W = 5    // 0..16 set bits
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               enable_i,
    input  logic [  WIDTH-1:0] bits_i,
    output logic [COUNT_W-1:0] count_o
);

  logic [GROUP_W-1:0] group_q[GROUPS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_q[group] <= '0;
      end
    end else if (enable_i) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_q[group] <= GROUP_W'(bits_i[4*group]) + GROUP_W'(bits_i[4*group+1]) +
                          GROUP_W'(bits_i[4*group+2]) + GROUP_W'(bits_i[4*group+3]);
      end
    end
  end

  // Two levels of adders of three and four bits.
  assign count_o = (COUNT_W'(group_q[0]) + COUNT_W'(group_q[1])) +
                   (COUNT_W'(group_q[2]) + COUNT_W'(group_q[3]));

  for (genvar group = 0; group < GROUPS; group++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) group_q[group] <= GROUP_W'(4))
    else $error("cedar_coinc_popcount: group count above four");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_i |=> count_o == COUNT_W'($countones(
      $past(bits_i)
  )))
  else $error("cedar_coinc_popcount: count differs from the set bits");

endmodule
