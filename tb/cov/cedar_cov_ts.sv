// cedar_cov_ts: cover points of the strobe generator's timestamp (test plan, cover points),
// bound into every cedar_strobe_gen: a carry out of the low and the middle 16-bit segment
// taken at the strobe, and the wrap of the whole 48-bit count.
module cedar_cov_ts (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  strobe_i,
    input cedar_pkg::timestamp_t timestamp_i,
    input cedar_pkg::timestamp_t timestamp_next_i
);
  cov_ts_carry_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      strobe_i && timestamp_i[15:0] == '1 && timestamp_next_i[15:0] == '0);
  cov_ts_carry_mid :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      strobe_i && timestamp_i[31:0] == '1 && timestamp_next_i[31:0] == '0);
  cov_ts_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      strobe_i && timestamp_i == '1 && timestamp_next_i == '0);
endmodule

bind cedar_strobe_gen cedar_cov_ts u_cov_ts (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .strobe_i        (strobe_q),
    .timestamp_i     (timestamp_q),
    .timestamp_next_i(timestamp_next_q)
);
