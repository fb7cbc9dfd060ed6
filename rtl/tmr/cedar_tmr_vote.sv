// cedar_tmr_vote: bitwise majority of three copies of a vector; the voter of every
// triplicated register and of every word of the store.
module cedar_tmr_vote #(
    parameter int unsigned WIDTH = 1
) (
    input  logic [WIDTH-1:0] copy_i[cedar_tmr_pkg::COPIES],
    output logic [WIDTH-1:0] vote_o
);

  assign vote_o = (copy_i[0] & copy_i[1]) | (copy_i[1] & copy_i[2]) | (copy_i[0] & copy_i[2]);

  // The majority put another way: where copies 0 and 1 agree they win, where they differ
  // copy 2 decides. The module has no clock, so the check is an immediate assertion.
  always_comb begin
    assert (((copy_i[0] ~^ copy_i[1]) & (vote_o ^ copy_i[0])) == '0 &&
            ((copy_i[0] ^ copy_i[1]) & (vote_o ^ copy_i[2])) == '0)
    else $error("cedar_tmr_vote: output is not the majority of the three copies");
  end

endmodule
