// fv_mem_arbiter: formal harness of the memory arbiter with three masters and two reads in
// flight at most. Masters hold each request until its grant (their obligation); grants, read
// responses (stray ones too) and read data are free; reset at any time. An independent model
// of the reads in flight routes each response.
`default_nettype none

module fv_mem_arbiter
  import cedar_pkg::*;
#(
    // Three masters exercise the round-robin order beyond a pair; a limit of two below the
    // tag FIFO's four exercises the hold-back.
    localparam int unsigned MASTERS   = 3,
    localparam int unsigned MAX_READS = 2
) (
    input logic     clk_i,
    input logic     rst_ni,
    input mem_req_t m_req_i   [MASTERS],
    input mem_rsp_t port_rsp_i
);

  localparam int unsigned MASTER_W = $clog2(MASTERS);
  // Model depth: one beyond the limit, so an excess read would be seen, not lost.
  localparam int unsigned MODEL_DEPTH = MAX_READS + 1;
  localparam int unsigned COUNT_W = $clog2(MODEL_DEPTH + 1);

  mem_rsp_t m_rsp     [MASTERS];
  mem_req_t port_req;
  logic     proto_err;

  cedar_mem_arbiter #(
      .MASTERS  (MASTERS),
      .MAX_READS(MAX_READS)
  ) u_arbiter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .m_req_i    (m_req_i),
      .m_rsp_o    (m_rsp),
      .port_req_o (port_req),
      .port_rsp_i (port_rsp_i),
      .proto_err_o(proto_err)
  );

  // Reset in the first cycle; later resets may come at any time.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Grants and responses as vectors, and the master whose request is on the port.
  logic [ MASTERS-1:0] gnt;
  logic [ MASTERS-1:0] rvalid;
  logic [MASTER_W-1:0] presented;
  always_comb begin
    for (int master = 0; master < MASTERS; master++) begin
      gnt[master]    = m_rsp[master].gnt;
      rvalid[master] = m_rsp[master].rvalid;
    end
  end
  assign presented = u_arbiter.sel;

  // Last cycle's requests and waits; the reads in flight, oldest first, by issuing master.
  mem_req_t                m_req_q       [    MASTERS];
  logic     [ MASTERS-1:0] m_wait_q;
  mem_req_t                port_req_q;
  logic                    port_wait_q;
  logic     [MASTER_W-1:0] presented_q;
  logic     [MASTER_W-1:0] reads_q       [MODEL_DEPTH];
  logic     [ COUNT_W-1:0] reads_count_q;
  logic                    stray_q;
  logic                    read_granted;
  logic                    response;

  assign read_granted = port_req.req && port_rsp_i.gnt && !port_req.we;
  assign response     = port_rsp_i.rvalid && reads_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_wait_q      <= '0;
      port_wait_q   <= 1'b0;
      port_req_q    <= '0;
      presented_q   <= '0;
      reads_count_q <= '0;
      stray_q       <= 1'b0;
      for (int master = 0; master < MASTERS; master++) begin
        m_req_q[master] <= '0;
      end
      for (int entry = 0; entry < MODEL_DEPTH; entry++) begin
        reads_q[entry] <= '0;
      end
    end else begin
      for (int master = 0; master < MASTERS; master++) begin
        m_req_q[master]  <= m_req_i[master];
        m_wait_q[master] <= m_req_i[master].req && !gnt[master];
      end
      port_req_q  <= port_req;
      port_wait_q <= port_req.req && !port_rsp_i.gnt;
      presented_q <= presented;
      for (int entry = 0; entry < MODEL_DEPTH; entry++) begin
        if (read_granted && entry == int'(reads_count_q) - int'(response)) begin
          reads_q[entry] <= presented;
        end else if (response && entry + 1 < MODEL_DEPTH) begin
          reads_q[entry] <= reads_q[entry+1];
        end
      end
      if (read_granted && !response && reads_count_q != COUNT_W'(MODEL_DEPTH)) begin
        reads_count_q <= reads_count_q + COUNT_W'(1);
      end else if (!read_granted && response) begin
        reads_count_q <= reads_count_q - COUNT_W'(1);
      end
      stray_q <= port_rsp_i.rvalid && reads_count_q == '0;
    end
  end

  // Masters: a request, with its fields, stays until granted.
  always_comb begin
    if (rst_ni) begin
      for (int master = 0; master < MASTERS; master++) begin
        if (m_wait_q[master]) begin
          assume (m_req_i[master] == m_req_q[master]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      // The port request and its fields stay stable until granted, and no other master is
      // switched in meanwhile: the waiting request is the presented master's own, unchanged.
      assert (!port_wait_q || (port_req == port_req_q && presented == presented_q));
      assert (!port_req.req || port_req == m_req_i[presented]);
      // A grant goes to the presented master only, in the cycle its request is accepted.
      assert (gnt == (port_req.req && port_rsp_i.gnt ? MASTERS'(1) << presented : '0));
      // Every read response goes to the master that issued the oldest read in flight; a
      // stray response goes to none and is flagged in the next cycle.
      assert (rvalid == (response ? MASTERS'(1) << reads_q[0] : '0));
      assert (proto_err == stray_q);
      // Reads outstanding never exceed the limit, and none is presented at the limit.
      assert (reads_count_q <= COUNT_W'(MAX_READS));
      assert (!(port_req.req && !port_req.we && reads_count_q >= COUNT_W'(MAX_READS)));
    end
  end

endmodule

`default_nettype wire
