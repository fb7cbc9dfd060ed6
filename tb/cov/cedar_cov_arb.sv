// cedar_cov_arb: cover points of the memory arbiter (test plan, cover points), bound into every
// cedar_mem_arbiter: masters 0 and 1 requesting in one cycle, a read of either held back at
// the read limit, and a stray rvalid.
module cedar_cov_arb (
    input logic clk_i,
    input logic rst_ni,
    input logic conflict_i,
    input logic read_held_i,
    input logic stray_i
);
  cov_arb_conflict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) conflict_i);
  cov_arb_read_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_held_i);
  cov_arb_stray_rvalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stray_i);
endmodule

bind cedar_mem_arbiter cedar_cov_arb u_cov_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .conflict_i(m_req_i[0].req && m_req_i[1].req),
    .read_held_i(!reads_ok && ((m_req_i[0].req && !m_req_i[0].we) ||
                               (m_req_i[1].req && !m_req_i[1].we))),
    .stray_i(stray)
);
