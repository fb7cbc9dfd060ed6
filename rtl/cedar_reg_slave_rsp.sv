// cedar_reg_slave_rsp: the response side of a companion block's register slave without wait
// states. The outcome of a transfer is taken in its setup cycle from the block's own decode and
// answered, registered, in the first access cycle; write_o marks that cycle for a write the
// decode accepted, so the block applies it at the end of the access phase.
module cedar_reg_slave_rsp #(
    parameter type reg_req_t = cedar_pkg::reg_req_t,
    parameter type reg_rsp_t = cedar_pkg::reg_rsp_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // The address and write data are the block\'s to decode; only the handshake is used here.
    // verilator lint_off UNUSEDSIGNAL
    input  reg_req_t                             reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    // Decode of the address in the setup cycle.
    input  logic                                 mapped_i,
    input  logic                                 read_only_i,
    input  logic                                 bad_value_i,
    input  logic     [cedar_pkg::REG_DATA_W-1:0] read_data_i,
    output logic                                 write_o,
    output reg_rsp_t                             reg_rsp_o
);

  logic                             setup;
  logic                             ready_q;
  logic                             error_q;
  logic                             write_ok_q;
  logic [cedar_pkg::REG_DATA_W-1:0] rdata_q;

  assign setup = reg_req_i.sel && !reg_req_i.enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      error_q    <= 1'b0;
      write_ok_q <= 1'b0;
      rdata_q    <= '0;
    end else begin
      ready_q <= setup;
      if (setup) begin
        error_q    <= !mapped_i || (reg_req_i.write && (read_only_i || bad_value_i));
        write_ok_q <= reg_req_i.write && mapped_i && !read_only_i && !bad_value_i;
        rdata_q    <= reg_req_i.write ? '0 : read_data_i;
      end else begin
        error_q    <= 1'b0;
        write_ok_q <= 1'b0;
      end
    end
  end

  always_comb begin
    reg_rsp_o        = '0;
    reg_rsp_o.ready  = ready_q;
    reg_rsp_o.rdata  = rdata_q;
    reg_rsp_o.slverr = error_q;
  end

  assign write_o = ready_q && write_ok_q && reg_req_i.sel && reg_req_i.enable;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Ready comes only in the first access cycle of a transfer, for one cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ready_q |-> reg_req_i.sel && reg_req_i.enable)
  else $error("cedar_reg_slave_rsp: ready outside an access phase");
  // No wait states: every access cycle is the first and the last.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reg_req_i.sel && reg_req_i.enable |-> ready_q)
  else $error("cedar_reg_slave_rsp: access phase not answered in its first cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |=> !ready_q)
  else $error("cedar_reg_slave_rsp: ready longer than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_q |-> ready_q)
  else $error("cedar_reg_slave_rsp: slave error outside ready");

endmodule
