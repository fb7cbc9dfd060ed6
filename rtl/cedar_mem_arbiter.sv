// cedar_mem_arbiter: MASTERS memory masters onto the one memory port. Round robin at request
// granularity, no switch while the presented request waits for its grant, reads held back at
// MAX_READS outstanding, and read data routed back in order through a tag FIFO of master
// indices. The port request is a multiplexer of the masters' request registers.
module cedar_mem_arbiter #(
    parameter int unsigned MASTERS   = 2,
    parameter int unsigned MAX_READS = cedar_pkg::MAX_READS_LIMIT,
    parameter type         req_t     = cedar_pkg::mem_req_t,
    parameter type         rsp_t     = cedar_pkg::mem_rsp_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t m_req_i    [MASTERS],
    output rsp_t m_rsp_o    [MASTERS],
    output req_t port_req_o,
    input  rsp_t port_rsp_i,
    output logic proto_err_o
);

  localparam int unsigned MAX_MASTERS = 8;
  localparam int unsigned MASTER_W = $clog2(MASTERS);
  localparam int unsigned TAGS = cedar_pkg::MAX_READS_LIMIT;
  localparam int unsigned TAG_PTR_W = $clog2(TAGS);
  localparam int unsigned TAG_CNT_W = $clog2(TAGS + 1);
  localparam logic [TAG_CNT_W-1:0] READ_LIMIT = TAG_CNT_W'(MAX_READS);

  if (MASTERS < 2 || MASTERS > MAX_MASTERS) begin : gen_masters_check
    $error("cedar_mem_arbiter: MASTERS must be 2 .. 8");
  end
  if (MAX_READS < 1 || MAX_READS > TAGS) begin : gen_reads_check
    $error("cedar_mem_arbiter: MAX_READS must be 1 .. 4");
  end

  typedef logic [MASTER_W-1:0] master_t;

  logic                    lock_q;  // the presented request waits for its grant
  master_t                 lock_sel_q;  // master presented while locked
  // Masters after the last accepted one in index order: they come first in the next choice.
  logic    [  MASTERS-1:0] after_last_q;
  master_t                 tag_q                                                [TAGS];
  logic    [TAG_PTR_W-1:0] tag_wr_ptr_q;
  logic    [TAG_PTR_W-1:0] tag_rd_ptr_q;
  logic    [TAG_CNT_W-1:0] outstanding_q;
  logic                    proto_err_q;

  logic                    reads_ok;
  logic    [  MASTERS-1:0] eligible;
  logic    [  MASTERS-1:0] eligible_after;
  master_t                 pick;
  master_t                 sel;
  logic                    present;
  logic    [  MASTERS-1:0] grant_sel;
  logic    [  MASTERS-1:0] resp_sel;
  logic                    accept;
  logic                    read_accept;
  logic                    resp_valid;
  logic                    stray;

  // Lowest set bit's index; the two encoders below work in parallel and a 2:1 multiplexer
  // picks one, so the choice stays a few gates deep at eight masters.
  function automatic master_t first_set(input logic [MASTERS-1:0] bits);
    master_t index;
    index = '0;
    for (int master = MASTERS - 1; master >= 0; master--) begin
      if (bits[master]) begin
        index = master_t'(master);
      end
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Selection: from registered master outputs and the arbiter's own registers only
  // ---------------------------------------------------------------------------------------
  assign reads_ok = outstanding_q < READ_LIMIT;
  for (genvar master = 0; master < MASTERS; master++) begin : gen_eligible
    assign eligible[master] = m_req_i[master].req && (m_req_i[master].we || reads_ok);
  end
  assign eligible_after = eligible & after_last_q;

  always_comb begin
    if (eligible_after != '0) begin
      pick = first_set(eligible_after);
    end else begin
      pick = first_set(eligible);
    end
  end

  always_comb begin
    if (lock_q) begin
      sel     = lock_sel_q;
      present = m_req_i[lock_sel_q].req;
    end else begin
      sel     = pick;
      present = eligible != '0;
    end
  end

  always_comb begin
    port_req_o     = m_req_i[sel];
    port_req_o.req = present;
  end

  // The late port inputs (gnt, rvalid) meet these decodes in one gate per master.
  for (genvar master = 0; master < MASTERS; master++) begin : gen_route_sel
    assign grant_sel[master] = present && (sel == master_t'(master));
    assign resp_sel[master]  = (outstanding_q != '0) && (tag_q[tag_rd_ptr_q] == master_t'(master));
  end

  assign accept      = present && port_rsp_i.gnt;
  assign read_accept = accept && !port_req_o.we;
  // A response with none outstanding is a protocol error and is passed to no master.
  assign resp_valid  = port_rsp_i.rvalid && (outstanding_q != '0);
  assign stray       = port_rsp_i.rvalid && (outstanding_q == '0);

  always_comb begin
    for (int master = 0; master < MASTERS; master++) begin
      m_rsp_o[master]        = '0;
      m_rsp_o[master].gnt    = port_rsp_i.gnt && grant_sel[master];
      m_rsp_o[master].rvalid = port_rsp_i.rvalid && resp_sel[master];
      m_rsp_o[master].rdata  = port_rsp_i.rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q       <= 1'b0;
      lock_sel_q   <= '0;
      after_last_q <= '1;
    end else begin
      if (accept) begin
        lock_q <= 1'b0;
        for (int master = 0; master < MASTERS; master++) begin
          after_last_q[master] <= master_t'(master) > sel;
        end
      end else if (present) begin
        lock_q     <= 1'b1;
        lock_sel_q <= sel;
      end else begin
        lock_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Tag FIFO of the reads in flight
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        tag_q[tag] <= '0;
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
  // Each property is written twice: as concurrent SVA with a message for simulation, and as
  // one expression over bookkeeping registers, the form a formal proof through read_slang
  // takes (FORMAL defined leaves only those). The bookkeeping is independent of the design:
  // last cycle's values, a shift-register model of the reads in flight, and the last
  // accepted master.
  logic    [MASTERS-1:0] chk_wait_q;
  req_t                  chk_req_q         [MASTERS];
  logic    [MASTERS-1:0] chk_gnt;
  logic    [MASTERS-1:0] chk_rvalid;
  logic                  chk_port_wait_q;
  req_t                  chk_port_req_q;
  master_t               chk_sel_q;
  master_t               chk_last_q;
  master_t               chk_reads_q       [   TAGS];
  logic    [TAG_CNT_W:0] chk_reads_count_q;
  logic                  chk_stray_q;
  logic                  chk_read_accept;
  logic                  chk_resp;
  logic                  chk_round_robin;

  for (genvar master = 0; master < MASTERS; master++) begin : gen_chk_vectors
    assign chk_gnt[master]    = m_rsp_o[master].gnt;
    assign chk_rvalid[master] = m_rsp_o[master].rvalid;
  end

  assign chk_read_accept = port_req_o.req && port_rsp_i.gnt && !port_req_o.we;
  assign chk_resp = port_rsp_i.rvalid && chk_reads_count_q != '0;

  // Distance of a master from the one after the last accepted, in the round-robin order.
  function automatic int unsigned chk_distance(input master_t master, input master_t last);
    return (int'(master) + MASTERS - int'(last) - 1) % MASTERS;
  endfunction

  // With no request waiting, no eligible master comes before the chosen one in the order.
  always_comb begin
    chk_round_robin = eligible == '0 || eligible[sel];
    for (int master = 0; master < MASTERS; master++) begin
      if (eligible[master] && chk_distance(
              master_t'(master), chk_last_q
          ) < chk_distance(
              sel, chk_last_q
          )) begin
        chk_round_robin = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_wait_q        <= '0;
      chk_port_wait_q   <= 1'b0;
      chk_port_req_q    <= '0;
      chk_sel_q         <= '0;
      chk_last_q        <= master_t'(MASTERS - 1);
      chk_reads_count_q <= '0;
      chk_stray_q       <= 1'b0;
      for (int master = 0; master < MASTERS; master++) begin
        chk_req_q[master] <= '0;
      end
      for (int tag = 0; tag < TAGS; tag++) begin
        chk_reads_q[tag] <= '0;
      end
    end else begin
      for (int master = 0; master < MASTERS; master++) begin
        chk_wait_q[master] <= m_req_i[master].req && !chk_gnt[master];
        chk_req_q[master]  <= m_req_i[master];
      end
      chk_port_wait_q <= port_req_o.req && !port_rsp_i.gnt;
      chk_port_req_q  <= port_req_o;
      chk_sel_q       <= sel;
      if (port_req_o.req && port_rsp_i.gnt) begin
        chk_last_q <= sel;
      end
      // Reads in flight, oldest in entry 0: a response shifts it out, a grant appends.
      for (int tag = 0; tag < TAGS; tag++) begin
        if (chk_read_accept && tag == int'(chk_reads_count_q) - int'(chk_resp)) begin
          chk_reads_q[tag] <= sel;
        end else if (chk_resp) begin
          chk_reads_q[tag] <= (tag + 1 < TAGS) ? chk_reads_q[(tag+1)%TAGS] : '0;
        end
      end
      chk_reads_count_q <= chk_reads_count_q + (TAG_CNT_W + 1)'(chk_read_accept) -
          (TAG_CNT_W + 1)'(chk_resp);
      chk_stray_q <= port_rsp_i.rvalid && chk_reads_count_q == '0;
    end
  end

`ifndef FORMAL
  // Simulation forms, with messages.
  for (genvar master = 0; master < MASTERS; master++) begin : gen_master_checks
    // A request and its fields stay stable until granted (an obligation of the masters).
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_wait_q[master] |-> m_req_i[master] == chk_req_q[master])
    else $error("cedar_mem_arbiter: master %0d changed its request before the grant", master);
    assert property (@(posedge clk_i) disable iff (!rst_ni) chk_gnt[master] |-> m_req_i[master].req)
    else $error("cedar_mem_arbiter: grant to master %0d without a request", master);
    // Every read response goes to the master that issued the oldest read in flight.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_rsp_i.rvalid && chk_reads_count_q != '0 |->
        chk_rvalid[master] == (chk_reads_q[0] == master_t'(master)))
    else $error("cedar_mem_arbiter: read data routed to the wrong master");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {lock_q, lock_sel_q, after_last_q, outstanding_q, tag_rd_ptr_q, tag_wr_ptr_q}
  ))
  else $error("cedar_mem_arbiter: unknown control state");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(chk_gnt) && $onehot0(chk_rvalid))
  else $error("cedar_mem_arbiter: grant or read data to more than one master");
  // The port request is held, from the same master, until its grant.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_port_wait_q |-> port_req_o == chk_port_req_q && sel == chk_sel_q)
  else $error("cedar_mem_arbiter: master switched while its request waited for the grant");
  // Round robin: with nothing waiting, the first eligible master after the last accepted.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !chk_port_wait_q |-> port_req_o.req == (eligible != '0) && chk_round_robin)
  else $error("cedar_mem_arbiter: round robin skipped an eligible master");
  // A read is presented only below the limit.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_req_o.req && !port_req_o.we |-> chk_reads_count_q < (TAG_CNT_W + 1)'(MAX_READS))
  else $error("cedar_mem_arbiter: read presented at the read limit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_stray_q |-> proto_err_o)
  else $error("cedar_mem_arbiter: stray read data not reported");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_rsp_i.rvalid && chk_reads_count_q == '0 |-> chk_rvalid == '0)
  else $error("cedar_mem_arbiter: stray read data passed to a master");
`endif

  // One-expression forms, for simulation and for the formal proof.
  for (genvar master = 0; master < MASTERS; master++) begin : gen_master_props
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !chk_wait_q[master] || m_req_i[master] == chk_req_q[master]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !chk_gnt[master] || m_req_i[master].req);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_rvalid[master] == (chk_resp && chk_reads_q[0] == master_t'(master)));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (chk_gnt & (chk_gnt - 1'b1)) == '0 && (chk_rvalid & (chk_rvalid - 1'b1)) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !chk_port_wait_q || (port_req_o == chk_port_req_q && sel == chk_sel_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_port_wait_q || (port_req_o.req == (eligible != '0) && chk_round_robin));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(port_req_o.req && !port_req_o.we) || chk_reads_count_q < (TAG_CNT_W + 1)'(MAX_READS));
  // Outstanding reads never exceed the limit, and the design's count agrees with the model's.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_reads_count_q <= (TAG_CNT_W + 1)'(MAX_READS) &&
      (TAG_CNT_W + 1)'(outstanding_q) == chk_reads_count_q)
  else $error("cedar_mem_arbiter: more reads outstanding than MAX_READS");
  // A stray response is flagged in the next cycle, and only then.
  assert property (@(posedge clk_i) disable iff (!rst_ni) proto_err_o == chk_stray_q);

endmodule
