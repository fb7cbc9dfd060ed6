// cedar_cov_reg: cover points of the register decoder (test plan, cover points), bound into
// every cedar_reg_decoder: a read and a write answered by a slave, a slave error, and an access
// to a block number beyond the decoder.
module cedar_cov_reg (
    input logic clk_i,
    input logic rst_ni,
    input logic access_end_i,
    input logic mapped_i,
    input logic write_i,
    input logic slverr_i
);
  cov_reg_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      access_end_i && mapped_i && !write_i && !slverr_i);
  cov_reg_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      access_end_i && mapped_i && write_i && !slverr_i);
  cov_reg_slave_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) access_end_i && mapped_i && slverr_i);
  cov_reg_unmapped_block :
  cover property (@(posedge clk_i) disable iff (!rst_ni) access_end_i && !mapped_i);
endmodule

bind cedar_reg_decoder cedar_cov_reg u_cov_reg (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .access_end_i(reg_req_i.sel && reg_req_i.enable && reg_rsp_o.ready),
    .mapped_i    (mapped),
    .write_i     (reg_req_i.write),
    .slverr_i    (reg_rsp_o.slverr)
);
