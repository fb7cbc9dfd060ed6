// cedar_cov_merge: cover points of the record merge (test plan, cover points), bound into every
// cedar_record_merge: a drop at each drop point, a drop run (two or more whole records lost
// before one accepted), and the gap FIFO full.
module cedar_cov_merge (
    input logic clk_i,
    input logic rst_ni,
    input logic fifo_drop_i,
    input logic staging_drop_i,
    input logic gap_push_i,
    input logic [cedar_pkg::GAP_COUNT_W-1:0] pending_gap_i,
    input logic gap_fifo_full_i
);
  cov_drop_merge_fifo :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_drop_i);
  cov_drop_staging :
  cover property (@(posedge clk_i) disable iff (!rst_ni) staging_drop_i);
  cov_drop_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gap_push_i && pending_gap_i >= 2);
  cov_gap_fifo_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) gap_fifo_full_i);
endmodule

bind cedar_record_merge cedar_cov_merge u_cov_merge (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fifo_drop_i    (fifo_drops != '0),
    .staging_drop_i (stg_drop),
    .gap_push_i     (gap_push),
    .pending_gap_i  (pending_gap_q),
    .gap_fifo_full_i(gap_fifo_full)
);
