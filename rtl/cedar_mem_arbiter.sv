// cedar_mem_arbiter: the command controller and the block writer onto the one memory port.
// Round robin at request granularity, no switch while the presented request waits for its
// grant, reads held back at CFG.max_reads outstanding, and read data routed back in order
// through a tag FIFO. The port request is a multiplexer of the masters' request registers.
module cedar_mem_arbiter #(
    parameter cedar_pkg::cfg_t CFG   = cedar_pkg::CFG_DEFAULT,
    parameter type             req_t = cedar_pkg::mem_req_t,
    parameter type             rsp_t = cedar_pkg::mem_rsp_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t m_req_i    [cedar_pkg::ARB_MASTERS],
    output rsp_t m_rsp_o    [cedar_pkg::ARB_MASTERS],
    output req_t port_req_o,
    input  rsp_t port_rsp_i,
    output logic proto_err_o
);

  localparam int unsigned MASTERS = cedar_pkg::ARB_MASTERS;
  localparam int unsigned TAGS = cedar_pkg::MAX_READS_LIMIT;
  localparam int unsigned TAG_PTR_W = $clog2(TAGS);
  localparam int unsigned TAG_CNT_W = $clog2(TAGS + 1);
  localparam logic [TAG_CNT_W-1:0] MAX_READS = CFG.max_reads;

  if (MASTERS != 2) begin : gen_masters_check
    $error("cedar_mem_arbiter: built for two masters");
  end
  if (CFG.max_reads < 3'd1 || 32'(CFG.max_reads) > TAGS) begin : gen_reads_check
    $error("cedar_mem_arbiter: max_reads must be 1..4");
  end

  logic                 lock_q;  // the presented request waits for its grant
  logic                 lock_sel_q;  // master presented while locked
  logic                 prio_q;  // master that wins a conflict
  logic                 tag_q                                                [   TAGS];
  logic [TAG_PTR_W-1:0] tag_wr_ptr_q;
  logic [TAG_PTR_W-1:0] tag_rd_ptr_q;
  logic [TAG_CNT_W-1:0] outstanding_q;
  logic                 proto_err_q;

  logic                 reads_ok;
  logic                 eligible                                             [MASTERS];
  logic                 sel;
  logic                 present;
  logic                 accept;
  logic                 read_accept;
  logic                 resp_valid;
  logic                 resp_master;
  logic                 stray;

  assign reads_ok = outstanding_q < MAX_READS;
  for (genvar master = 0; master < MASTERS; master++) begin : gen_eligible
    assign eligible[master] = m_req_i[master].req && (m_req_i[master].we || reads_ok);
  end

  // Selection from registered master outputs and the arbiter's own registers only.
  always_comb begin
    if (lock_q) begin
      sel     = lock_sel_q;
      present = m_req_i[lock_sel_q].req;
    end else if (eligible[prio_q]) begin
      sel     = prio_q;
      present = 1'b1;
    end else begin
      sel     = !prio_q;
      present = eligible[!prio_q];
    end
  end

  always_comb begin
    port_req_o     = m_req_i[sel];
    port_req_o.req = present;
  end

  assign accept      = present && port_rsp_i.gnt;
  assign read_accept = accept && !m_req_i[sel].we;

  // Read responses: the tag FIFO head names the master; a response with none outstanding is
  // a protocol error and is not passed on.
  assign resp_valid  = port_rsp_i.rvalid && (outstanding_q != '0);
  assign resp_master = tag_q[tag_rd_ptr_q];
  assign stray       = port_rsp_i.rvalid && (outstanding_q == '0);

  always_comb begin
    for (int master = 0; master < MASTERS; master++) begin
      m_rsp_o[master]        = '0;
      m_rsp_o[master].gnt    = accept && (sel == 1'(master));
      m_rsp_o[master].rvalid = resp_valid && (resp_master == 1'(master));
      m_rsp_o[master].rdata  = port_rsp_i.rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q     <= 1'b0;
      lock_sel_q <= 1'b0;
      prio_q     <= 1'(cedar_pkg::ARB_CMD);
    end else begin
      if (accept) begin
        lock_q <= 1'b0;
        prio_q <= !sel;
      end else if (present) begin
        lock_q     <= 1'b1;
        lock_sel_q <= sel;
      end else begin
        lock_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        tag_q[tag] <= 1'b0;
      end
      tag_wr_ptr_q  <= '0;
      tag_rd_ptr_q  <= '0;
      outstanding_q <= '0;
      proto_err_q   <= 1'b0;
    end else begin
      if (read_accept) begin
        tag_q[tag_wr_ptr_q] <= sel;
        tag_wr_ptr_q <= tag_wr_ptr_q + TAG_PTR_W'(1);
      end
      if (resp_valid) begin
        tag_rd_ptr_q <= tag_rd_ptr_q + TAG_PTR_W'(1);
      end
      if (read_accept && !resp_valid) begin
        outstanding_q <= outstanding_q + TAG_CNT_W'(1);
      end else if (!read_accept && resp_valid) begin
        outstanding_q <= outstanding_q - TAG_CNT_W'(1);
      end
      proto_err_q <= stray;
    end
  end

  assign proto_err_o = proto_err_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Each master holds its request until granted (written out per master: Verilator 5.052
  // shares the sampled value of $stable between iterations of a generate loop).
  logic                             chk_cmd_req;
  logic                             chk_cmd_we;
  logic [cedar_pkg::MEM_ADDR_W-1:0] chk_cmd_addr;
  logic [cedar_pkg::MEM_DATA_W-1:0] chk_cmd_wdata;
  logic                             chk_cmd_gnt;
  logic                             chk_wr_req;
  logic                             chk_wr_we;
  logic [cedar_pkg::MEM_ADDR_W-1:0] chk_wr_addr;
  logic [cedar_pkg::MEM_DATA_W-1:0] chk_wr_wdata;
  logic                             chk_wr_gnt;
  assign chk_cmd_req   = m_req_i[cedar_pkg::ARB_CMD].req;
  assign chk_cmd_we    = m_req_i[cedar_pkg::ARB_CMD].we;
  assign chk_cmd_addr  = m_req_i[cedar_pkg::ARB_CMD].addr;
  assign chk_cmd_wdata = m_req_i[cedar_pkg::ARB_CMD].wdata;
  assign chk_cmd_gnt   = m_rsp_o[cedar_pkg::ARB_CMD].gnt;
  assign chk_wr_req    = m_req_i[cedar_pkg::ARB_WRITER].req;
  assign chk_wr_we     = m_req_i[cedar_pkg::ARB_WRITER].we;
  assign chk_wr_addr   = m_req_i[cedar_pkg::ARB_WRITER].addr;
  assign chk_wr_wdata  = m_req_i[cedar_pkg::ARB_WRITER].wdata;
  assign chk_wr_gnt    = m_rsp_o[cedar_pkg::ARB_WRITER].gnt;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_cmd_req && !chk_cmd_gnt |=>
                   chk_cmd_req && $stable(
      chk_cmd_we
  ) && $stable(
      chk_cmd_addr
  ) && $stable(
      chk_cmd_wdata
  ))
  else $error("cedar_mem_arbiter: command controller changed its request before the grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_wr_req && !chk_wr_gnt |=>
                   chk_wr_req && $stable(
      chk_wr_we
  ) && $stable(
      chk_wr_addr
  ) && $stable(
      chk_wr_wdata
  ))
  else $error("cedar_mem_arbiter: block writer changed its request before the grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_cmd_gnt |-> chk_cmd_req)
  else $error("cedar_mem_arbiter: grant to the command controller without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_wr_gnt |-> chk_wr_req)
  else $error("cedar_mem_arbiter: grant to the block writer without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   port_req_o.req && !port_rsp_i.gnt |=>
                   port_req_o.req && $stable(
      port_req_o.we
  ) && $stable(
      port_req_o.addr
  ) && $stable(
      port_req_o.wdata
  ))
  else $error("cedar_mem_arbiter: port request changed before the grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(m_rsp_o[cedar_pkg::ARB_CMD].gnt && m_rsp_o[cedar_pkg::ARB_WRITER].gnt))
  else $error("cedar_mem_arbiter: grant not one-hot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(m_rsp_o[cedar_pkg::ARB_CMD].rvalid && m_rsp_o[cedar_pkg::ARB_WRITER].rvalid))
  else $error("cedar_mem_arbiter: read data routed to both masters");
  // Selection of the previous cycle, kept only for the next two checks.
  logic chk_sel_q;
  logic chk_accepted_q;
  logic chk_waited_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_sel_q      <= 1'b0;
      chk_accepted_q <= 1'b0;
      chk_waited_q   <= 1'b0;
    end else begin
      chk_sel_q      <= sel;
      chk_accepted_q <= accept;
      chk_waited_q   <= present && !port_rsp_i.gnt;
    end
  end

  // No switch while the presented request waits for its grant.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_waited_q |-> present && sel == chk_sel_q)
  else $error("cedar_mem_arbiter: master switched while its request waited for the grant");
  // Round robin: after an accepted request the other master, if eligible, goes next.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_accepted_q && eligible[!chk_sel_q] |-> sel == !chk_sel_q)
  else $error("cedar_mem_arbiter: round robin skipped the other master");
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= MAX_READS)
  else $error("cedar_mem_arbiter: more reads outstanding than max_reads");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   port_req_o.req && !port_req_o.we |-> outstanding_q < MAX_READS)
  else $error("cedar_mem_arbiter: read presented at the read limit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) stray |=> proto_err_o)
  else $error("cedar_mem_arbiter: stray read data not reported");

endmodule
