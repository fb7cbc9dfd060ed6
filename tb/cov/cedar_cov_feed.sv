// cedar_cov_feed: cover points of the record feed (test plan, cover points), bound into every
// cedar_record_feed: a record dropped for its age at the head of staging, and an accepted
// record that carries the drops of aged records before it.
module cedar_cov_feed (
    input logic clk_i,
    input logic rst_ni,
    input logic age_drop_i,
    input logic aged_carried_i
);
  cov_drop_age :
  cover property (@(posedge clk_i) disable iff (!rst_ni) age_drop_i);
  cov_drop_age_carried :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aged_carried_i);
endmodule

bind cedar_record_feed cedar_cov_feed u_cov_feed (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .age_drop_i    (drop),
    .aged_carried_i(push && pending_q != '0)
);
