// cedar_cov_top: cover points of the whole chip (test plan, cover points), bound into every
// cedar_daq: a memory grant withheld while the staging buffer is full, and a reset at the pin
// while a run is on.
module cedar_cov_top (
    input logic clk_i,
    input logic rst_ni,
    input logic staging_full_i,
    input logic mem_req_i,
    input logic mem_gnt_i,
    input logic run_i
);
  logic running_seen_q;

  initial running_seen_q = 1'b0;
  always @(posedge clk_i) begin
    running_seen_q <= rst_ni && run_i;
  end

  cov_top_grant_withheld_staging_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) staging_full_i && mem_req_i && !mem_gnt_i);
  cov_top_reset_running :
  cover property (@(posedge clk_i) !rst_ni && running_seen_q);
endmodule

bind cedar_daq cedar_cov_top u_cov_top (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .staging_full_i(stg_full),
    .mem_req_i     (mem_req_o),
    .mem_gnt_i     (mem_gnt_i),
    .run_i         (run)
);
