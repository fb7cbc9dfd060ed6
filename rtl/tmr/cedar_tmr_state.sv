// cedar_tmr_state: triplicated state register. Three copies feed a voter; the next value is
// computed by the caller from the voted value only, and all three copies take it at every
// edge, so an upset of one copy is overwritten at the next edge and never reaches q_o.
module cedar_tmr_state #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  localparam int unsigned COPIES = cedar_tmr_pkg::COPIES;

  logic [WIDTH-1:0] copy_q[COPIES];

  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_copy
    // The copies have the same next value: keep stops synthesis from merging them into one.
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q[copy] <= RESET_VALUE;
      end else begin
        copy_q[copy] <= d_i;
      end
    end
  end

  cedar_tmr_vote #(
      .WIDTH(WIDTH)
  ) u_vote (
      .copy_i(copy_q),
      .vote_o(q_o)
  );

  // With at most one copy of a bit upset, the vote is the value written at the last edge.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> q_o == $past(d_i))
  else $error("cedar_tmr_state: voted value differs from the value written");

endmodule
