// tb_writer: unit test of the record path and block writer: cedar_record_merge,
// cedar_staging_fifo, cedar_block_writer and cedar_mem_arbiter wired as in the top level,
// driven by per-datapath record sources, with the SRAM model, a random second memory master
// and the block consumer. Expected blocks come from the C block packer model.
module tb_writer;
  import cedar_pkg::*;
  import cedar_tb_pkg::*;
  import tb_writer_pkg::*;

  localparam cfg_t CFG = WRITER_CFG;
  localparam int unsigned NDP = WRITER_NDP;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  writer_if #(.NDP(NDP)) wif (.clk_i(clk));
  cedar_mem_if port_if (.clk_i(clk));
  cedar_mem_if cmd_if (.clk_i(clk));

  mem_req_t master_req[ARB_MASTERS];
  mem_rsp_t master_rsp[ARB_MASTERS];
  mem_req_t port_req;
  mem_rsp_t port_rsp;

  logic stg_full;
  logic stg_empty;
  logic [$clog2(int'(CFG.staging_depth) + 1)-1:0] stg_level;
  logic stg_rd_valid;
  logic [RECORD_W-1:0] stg_rd_data;
  logic stg_pop;
  logic gap_pop;
  logic [GAP_COUNT_W-1:0] gap_count;
  logic gap_empty;
  logic [2:0] merge_drop_inc;
  logic rec_valid;
  logic [MEM_DATA_W-1:0] rec_word;
  logic rec_first;
  logic [REC_LEN_W-1:0] rec_len;
  timestamp_t rec_ts;
  logic [GAP_COUNT_W-1:0] rec_drops;
  logic rec_ready;
  logic wr_flush_req;

  cedar_record_merge #(
      .CFG(CFG)
  ) u_merge (
      .clk_i         (clk),
      .rst_ni        (wif.rst_n),
      .dp_rec_valid_i(wif.dp_rec_valid),
      .dp_rec_i      (wif.dp_rec),
      .slot_i        (wif.slot),
      .tick_i        (wif.tick),
      .stg_wr_valid_o(wif.stg_wr_valid),
      .stg_wr_data_o (wif.stg_wr_data),
      .stg_full_i    (stg_full),
      .gap_pop_i     (gap_pop),
      .gap_count_o   (gap_count),
      .gap_empty_o   (gap_empty),
      .drop_inc_o    (merge_drop_inc),
      .empty_o       (wif.merge_empty)
  );

  cedar_staging_fifo #(
      .CFG(CFG)
  ) u_staging (
      .clk_i     (clk),
      .rst_ni    (wif.rst_n),
      .wr_valid_i(wif.stg_wr_valid),
      .wr_data_i (wif.stg_wr_data),
      .full_o    (stg_full),
      .empty_o   (stg_empty),
      .level_o   (stg_level),
      .rd_valid_o(stg_rd_valid),
      .rd_data_o (stg_rd_data),
      .rd_pop_i  (stg_pop)
  );

  cedar_record_feed u_feed (
      .clk_i           (clk),
      .rst_ni          (wif.rst_n),
      .stg_valid_i     (stg_rd_valid),
      .stg_data_i      (stg_rd_data),
      .stg_pop_o       (stg_pop),
      .gap_pop_o       (gap_pop),
      .gap_count_i     (gap_count),
      .timestamp_i     (wif.timestamp),
      .merge_drop_inc_i(merge_drop_inc),
      .drop_inc_o      (wif.drop_inc),
      .flush_req_i     (wif.flush_req),
      .flush_req_o     (wr_flush_req),
      .rec_valid_o     (rec_valid),
      .rec_word_o      (rec_word),
      .rec_first_o     (rec_first),
      .rec_len_o       (rec_len),
      .rec_ts_o        (rec_ts),
      .rec_drops_o     (rec_drops),
      .rec_ready_i     (rec_ready)
  );

  cedar_block_writer #(
      .WCFG (daq_writer_cfg(CFG)),
      .req_t(mem_req_t),
      .rsp_t(mem_rsp_t)
  ) u_writer (
      .clk_i          (clk),
      .rst_ni         (wif.rst_n),
      .rec_valid_i    (rec_valid),
      .rec_word_i     (rec_word),
      .rec_first_i    (rec_first),
      .rec_len_i      (rec_len),
      .rec_ts_i       (rec_ts),
      .rec_drops_i    (rec_drops),
      .rec_ready_o    (rec_ready),
      .timestamp_i    (wif.timestamp),
      .strobe_i       (wif.strobe),
      .stream_start_i (wif.stream_start),
      .stream_blocks_i(wif.stream_blocks),
      .flush_req_i    (wr_flush_req),
      .flush_done_o   (wif.flush_done),
      .streaming_o    (wif.streaming),
      .ring_full_o    (wif.ring_full),
      .block_exposed_o(wif.block_exposed),
      .block_irq_o    (wif.block_irq),
      .mem_req_o      (master_req[ARB_WRITER]),
      .mem_rsp_i      (master_rsp[ARB_WRITER])
  );

  cedar_mem_arbiter #(
      .MASTERS  (ARB_MASTERS),
      .MAX_READS(int'(CFG.max_reads)),
      .req_t    (mem_req_t),
      .rsp_t    (mem_rsp_t)
  ) u_arbiter (
      .clk_i      (clk),
      .rst_ni     (wif.rst_n),
      .m_req_i    (master_req),
      .m_rsp_o    (master_rsp),
      .port_req_o (port_req),
      .port_rsp_i (port_rsp),
      .proto_err_o(wif.proto_err)
  );

  // The second master stands in for the command controller.
  assign master_req[ARB_CMD].req = cmd_if.req;
  assign master_req[ARB_CMD].we = cmd_if.we;
  assign master_req[ARB_CMD].addr = cmd_if.addr;
  assign master_req[ARB_CMD].wdata = cmd_if.wdata;
  assign cmd_if.gnt = master_rsp[ARB_CMD].gnt;
  assign cmd_if.rvalid = master_rsp[ARB_CMD].rvalid;
  assign cmd_if.rdata = master_rsp[ARB_CMD].rdata;

  // What the bench attributes drops by: the merge's own drops, and the feed's staging pops.
  assign wif.merge_drop_inc = merge_drop_inc;
  assign wif.stg_pop = stg_pop;

  // The writer's request as it leaves the writer, before arbitration.
  assign wif.wr_request = master_req[ARB_WRITER];
  assign wif.wr_gnt = master_rsp[ARB_WRITER].gnt;

  assign port_if.req = port_req.req;
  assign port_if.we = port_req.we;
  assign port_if.addr = port_req.addr;
  assign port_if.wdata = port_req.wdata;
  assign port_rsp.gnt = port_if.gnt;
  assign port_rsp.rvalid = port_if.rvalid;
  assign port_rsp.rdata = port_if.rdata;

  initial begin
    int unsigned seed;
    string test_name;
    writer_env env;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "full_rate";
    env = new(wif, port_if, cmd_if, seed);
    env.run_test(test_name);
    $display("TEST PASSED");
    $finish;
  end

endmodule
