// cedar_reg_decoder: one register-port master onto BLOCKS companion slaves. The block number
// in address bits 11:8 picks the slave that sees sel and enable and whose response returns; a
// block number without a slave is answered here, in the first access cycle, with slave error.
// Combinational, so no cycle is added; the clock and reset serve the assertions only.
module cedar_reg_decoder #(
    parameter int unsigned BLOCKS    = 1,
    parameter type         reg_req_t = cedar_pkg::reg_req_t,
    parameter type         reg_rsp_t = cedar_pkg::reg_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    output reg_req_t blk_req_o[BLOCKS],
    input  reg_rsp_t blk_rsp_i[BLOCKS]
);
  import cedar_pkg::*;

  localparam int unsigned MAX_BLOCKS = 1 << REG_BLOCK_W;

  if (BLOCKS < 1 || BLOCKS > MAX_BLOCKS) begin : gen_blocks_check
    $error("cedar_reg_decoder: BLOCKS must be 1 .. 16");
  end

  logic     [REG_BLOCK_W-1:0] block;
  logic                       mapped;
  logic     [     BLOCKS-1:0] hit;
  // Responses padded to every block number, so the block number indexes them directly.
  reg_rsp_t                   rsp_all [MAX_BLOCKS];
  reg_rsp_t                   own_rsp;

  assign block  = reg_req_i.addr[REG_BUS_ADDR_W-1:REG_ADDR_W];
  assign mapped = 32'(block) < BLOCKS;

  for (genvar blk = 0; blk < BLOCKS; blk++) begin : gen_hit
    assign hit[blk] = block == REG_BLOCK_W'(blk);
  end

  for (genvar blk = 0; blk < BLOCKS; blk++) begin : gen_blk_req
    always_comb begin
      blk_req_o[blk]        = reg_req_i;
      blk_req_o[blk].sel    = reg_req_i.sel && hit[blk];
      blk_req_o[blk].enable = reg_req_i.enable && hit[blk];
    end
  end

  always_comb begin
    for (int blk = 0; blk < MAX_BLOCKS; blk++) begin
      rsp_all[blk] = '0;
    end
    for (int blk = 0; blk < BLOCKS; blk++) begin
      rsp_all[blk] = blk_rsp_i[blk];
    end
  end

  // An unmapped block number: the access phase ends at once, failed, reading zero.
  always_comb begin
    own_rsp        = '0;
    own_rsp.ready  = reg_req_i.sel && reg_req_i.enable;
    own_rsp.slverr = 1'b1;
  end

  assign reg_rsp_o = mapped ? rsp_all[block] : own_rsp;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Each property is written twice: as concurrent SVA with a message for simulation, and as
  // one expression over bookkeeping registers, the form a formal proof through read_slang
  // takes (FORMAL defined leaves only those). The master's obligations are checked here
  // because every transfer of the system passes this point.
  logic     [MAX_BLOCKS-1:0] chk_blk_sel;
  logic     [MAX_BLOCKS-1:0] chk_blk_enable;
  logic                      chk_ready_q;  // last cycle was an access cycle with ready
  logic                      chk_open;  // a transfer was open last cycle and goes on
  logic                      chk_end;  // last cycle ended an access phase
  reg_req_t                  chk_req_q;
  logic                      chk_fields_same;
  logic                      chk_route_ok;

  always_comb begin
    chk_blk_sel    = '0;
    chk_blk_enable = '0;
    for (int blk = 0; blk < BLOCKS; blk++) begin
      chk_blk_sel[blk]    = blk_req_o[blk].sel;
      chk_blk_enable[blk] = blk_req_o[blk].enable;
    end
  end

  // Every slave sees the master's fields; sel and enable only where the block number points.
  always_comb begin
    chk_route_ok = 1'b1;
    for (int blk = 0; blk < BLOCKS; blk++) begin
      if (blk_req_o[blk].write != reg_req_i.write || blk_req_o[blk].addr != reg_req_i.addr ||
          blk_req_o[blk].wdata != reg_req_i.wdata ||
          blk_req_o[blk].sel != (reg_req_i.sel && 32'(block) == blk) ||
          blk_req_o[blk].enable != (reg_req_i.enable && 32'(block) == blk)) begin
        chk_route_ok = 1'b0;
      end
    end
  end

  assign chk_fields_same = reg_req_i.write == chk_req_q.write && reg_req_i.addr == chk_req_q.addr
      && reg_req_i.wdata == chk_req_q.wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_ready_q <= 1'b0;
      chk_req_q   <= '0;
    end else begin
      chk_ready_q <= reg_req_i.sel && reg_req_i.enable && reg_rsp_o.ready;
      chk_req_q   <= reg_req_i;
    end
  end

  assign chk_open = chk_req_q.sel && !chk_ready_q;
  assign chk_end  = chk_req_q.sel && chk_req_q.enable && chk_ready_q;

`ifndef FORMAL
  // Simulation forms, with messages.
  // Master: enable only with sel and only after a setup cycle; after an access phase ends,
  // a new transfer starts with a setup cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_req_i.enable |-> reg_req_i.sel && chk_open)
  else $error("cedar_reg_decoder: enable without sel or without a setup cycle");
  // Master: the request is stable from the setup cycle to the end of the access phase. The
  // master may abandon a transfer that the slave does not answer (its timeout): sel and
  // enable then fall together.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_open |-> (reg_req_i.sel && reg_req_i.enable && chk_fields_same) ||
      (!reg_req_i.sel && !reg_req_i.enable && chk_req_q.enable))
  else $error("cedar_reg_decoder: request changed or withdrawn before ready");
  // Master: one transfer at a time; none continues past its ready.
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_end |-> !reg_req_i.enable)
  else $error("cedar_reg_decoder: access phase continued after ready");
  // Decoder: at most one slave selected, the addressed one, with the master's fields.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      chk_blk_sel
  ) && $onehot0(
      chk_blk_enable
  ) && chk_route_ok)
  else $error("cedar_reg_decoder: request routed to the wrong slave");
  // Decoder: an unmapped block number reaches no slave and fails in its first access cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_req_i.sel && !mapped |-> chk_blk_sel == '0)
  else $error("cedar_reg_decoder: slave selected for an unmapped block number");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_req_i.sel && reg_req_i.enable && !mapped |->
      reg_rsp_o.ready && reg_rsp_o.slverr && reg_rsp_o.rdata == '0)
  else $error("cedar_reg_decoder: unmapped block number not answered with slave error");
  // Decoder: a mapped block number returns that slave's response unchanged.
  for (genvar blk = 0; blk < BLOCKS; blk++) begin : gen_rsp_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        block == REG_BLOCK_W'(blk) |-> reg_rsp_o == blk_rsp_i[blk])
    else $error("cedar_reg_decoder: response of block %0d not returned", blk);
  end
`endif

  // One-expression forms, for simulation and for the formal proof.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reg_req_i.enable || (reg_req_i.sel && chk_open));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !chk_open || (reg_req_i.sel && reg_req_i.enable && chk_fields_same) ||
      (!reg_req_i.sel && !reg_req_i.enable && chk_req_q.enable));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chk_end || !reg_req_i.enable);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (chk_blk_sel & (chk_blk_sel - 1'b1)) == '0 &&
      (chk_blk_enable & (chk_blk_enable - 1'b1)) == '0 && chk_route_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(reg_req_i.sel && !mapped) || chk_blk_sel == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(reg_req_i.sel && reg_req_i.enable && !mapped) ||
      (reg_rsp_o.ready && reg_rsp_o.slverr && reg_rsp_o.rdata == '0));
  for (genvar blk = 0; blk < BLOCKS; blk++) begin : gen_rsp_props
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        block != REG_BLOCK_W'(blk) || reg_rsp_o == blk_rsp_i[blk]);
  end

endmodule
