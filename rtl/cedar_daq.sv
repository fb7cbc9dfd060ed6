// cedar_daq: top level of the readout chip's digital part. Plain pad ports outside; the
// memory port and the companions' register master port are carried inside as
// request/response structs. One configuration parameter.
module cedar_daq #(
    parameter cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        doorbell_i,
    output logic                                        reply_irq_o,
    output logic                                        block_irq_o,
    output logic                                        sample_strobe_o,
    input  logic [CFG.channels*cedar_pkg::SAMPLE_W-1:0] sample_i,
    output logic                                        mem_req_o,
    output logic                                        mem_we_o,
    output logic [           cedar_pkg::MEM_ADDR_W-1:0] mem_addr_o,
    output logic [           cedar_pkg::MEM_DATA_W-1:0] mem_wdata_o,
    input  logic                                        mem_gnt_i,
    input  logic                                        mem_rvalid_i,
    input  logic [           cedar_pkg::MEM_DATA_W-1:0] mem_rdata_i,
    output logic                                        spi_sclk_o,
    output logic                                        spi_cs_no,
    output logic                                        spi_sdio_o,
    output logic                                        spi_sdio_oe_o,
    input  logic                                        spi_sdio_i,
    output logic                                        reg_sel_o,
    output logic                                        reg_enable_o,
    output logic                                        reg_write_o,
    output logic [       cedar_pkg::REG_BUS_ADDR_W-1:0] reg_addr_o,
    output logic [           cedar_pkg::REG_DATA_W-1:0] reg_wdata_o,
    input  logic                                        reg_ready_i,
    input  logic [           cedar_pkg::REG_DATA_W-1:0] reg_rdata_i,
    input  logic                                        reg_slverr_i
);
  import cedar_pkg::*;

  localparam int unsigned NDP = (int'(CFG.channels) + SLOTS_PER_DP - 1) / SLOTS_PER_DP;

  typedef mem_req_t req_t;
  typedef mem_rsp_t rsp_t;

  // ---------------------------------------------------------------------------------------
  // Reset and asynchronous inputs
  // ---------------------------------------------------------------------------------------
  logic rst_n;
  logic doorbell_sync;
  logic sdio_sync;

  cedar_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_n)
  );

  cedar_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_doorbell_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i(doorbell_i),
      .data_o(doorbell_sync)
  );

  // SDIO idles high through the pad's pull-up, so the synchronizer resets to 1.
  cedar_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sdio_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .data_i(spi_sdio_i),
      .data_o(sdio_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Strobe, capture and the channel datapaths
  // ---------------------------------------------------------------------------------------
  logic                                      strobe;
  logic       [SLOT_W-1:0]                   phase;
  timestamp_t                                timestamp;
  logic                                      run;
  logic                                      in_tick;
  logic       [SLOT_W-1:0]                   in_slot;
  timestamp_t                                in_ts;
  logic                                      in_run;
  logic                                      in_valid          [NDP];
  sample_t                                   in_sample         [NDP];
  logic                                      capture;
  timestamp_t                                capture_ts;
  logic                                      capture_run;

  logic       [   NDP-1:0]                   bank_wr_valid;
  bank_wr_t                                  bank_wr;
  logic       [   NDP-1:0][SLOTS_PER_DP-1:0] bank_busy;
  logic       [   NDP-1:0]                   bank_applied;
  // The controller writes one channel at a time and so knows the slot; the datapath's own
  // report of it is checked against the write below.
  logic       [   NDP-1:0][      SLOT_W-1:0] bank_applied_slot;
  timestamp_t [   NDP-1:0]                   bank_applied_ts;
  logic       [   NDP-1:0]                   dp_out_tick;
  logic       [   NDP-1:0][      SLOT_W-1:0] dp_out_slot;
  logic       [   NDP-1:0]                   dp_out_valid;
  logic       [   NDP-1:0]                   dp_rec_valid_vec;
  logic                                      dp_rec_valid      [NDP];
  record_t                                   dp_rec            [NDP];

  cedar_strobe_gen u_strobe_gen (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .strobe_o   (strobe),
      .phase_o    (phase),
      .timestamp_o(timestamp)
  );

  assign sample_strobe_o = strobe;

  cedar_sample_capture #(
      .CFG(CFG)
  ) u_capture (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .strobe_i     (strobe),
      .timestamp_i  (timestamp),
      .run_i        (run),
      .sample_i     (sample_i),
      .in_tick_o    (in_tick),
      .in_slot_o    (in_slot),
      .in_ts_o      (in_ts),
      .in_run_o     (in_run),
      .in_valid_o   (in_valid),
      .in_sample_o  (in_sample),
      .capture_o    (capture),
      .capture_ts_o (capture_ts),
      .capture_run_o(capture_run)
  );

  for (genvar dp = 0; dp < NDP; dp++) begin : gen_dp
    cedar_channel_dp #(
        .CFG     (CFG),
        .DP_INDEX(dp)
    ) u_dp (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .in_valid_i         (in_valid[dp]),
        .in_tick_i          (in_tick),
        .in_slot_i          (in_slot),
        .in_sample_i        (in_sample[dp]),
        .in_ts_i            (in_ts),
        .in_run_i           (in_run),
        .bank_wr_valid_i    (bank_wr_valid[dp]),
        .bank_wr_i          (bank_wr),
        .bank_busy_o        (bank_busy[dp]),
        .bank_applied_o     (bank_applied[dp]),
        .bank_applied_slot_o(bank_applied_slot[dp]),
        .bank_applied_ts_o  (bank_applied_ts[dp]),
        .out_tick_o         (dp_out_tick[dp]),
        .out_slot_o         (dp_out_slot[dp]),
        .out_valid_o        (dp_out_valid[dp]),
        .rec_valid_o        (dp_rec_valid_vec[dp]),
        .rec_o              (dp_rec[dp])
    );

    assign dp_rec_valid[dp] = dp_rec_valid_vec[dp];
  end

  // ---------------------------------------------------------------------------------------
  // Record path and block writer
  // ---------------------------------------------------------------------------------------
  logic                                              stg_wr_valid;
  record_t                                           stg_wr_data;
  logic                                              stg_full;
  logic                                              stg_empty;
  logic    [$clog2(int'(CFG.staging_depth) + 1)-1:0] stg_level;
  logic                                              stg_rd_valid;
  logic    [                           RECORD_W-1:0] stg_rd_data;
  logic                                              stg_pop;
  logic                                              gap_pop;
  logic    [                        GAP_COUNT_W-1:0] gap_count;
  logic                                              gap_empty;
  logic    [                                    2:0] drop_inc;
  logic                                              merge_empty;
  logic                                              stream_start;
  logic    [                                   31:0] stream_blocks;
  logic                                              streaming;
  logic                                              flush_req;
  logic                                              flush_done;
  logic                                              ring_full;
  logic                                              block_exposed;
  logic                                              proto_err;
  req_t                                              master_req    [ARB_MASTERS];
  rsp_t                                              master_rsp    [ARB_MASTERS];
  req_t                                              port_req;
  rsp_t                                              port_rsp;

  // Feed and writer: the merge's drops pass through the feed, which adds its own.
  logic    [                                    2:0] merge_drops;
  logic                                              rec_valid;
  logic    [                         MEM_DATA_W-1:0] rec_word;
  logic                                              rec_first;
  logic    [                          REC_LEN_W-1:0] rec_len;
  logic    [                               TS_W-1:0] rec_ts;
  logic    [                        GAP_COUNT_W-1:0] rec_drops;
  logic                                              rec_ready;
  logic                                              wr_flush_req;

  // Datapaths run in step: datapath 0's output slot stands for all of them.
  cedar_record_merge #(
      .CFG(CFG)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .dp_rec_valid_i(dp_rec_valid),
      .dp_rec_i      (dp_rec),
      .slot_i        (dp_out_slot[0]),
      .tick_i        (dp_out_tick[0]),
      .stg_wr_valid_o(stg_wr_valid),
      .stg_wr_data_o (stg_wr_data),
      .stg_full_i    (stg_full),
      .gap_pop_i     (gap_pop),
      .gap_count_o   (gap_count),
      .gap_empty_o   (gap_empty),
      .drop_inc_o    (merge_drops),
      .empty_o       (merge_empty)
  );

  cedar_staging_fifo #(
      .CFG(CFG)
  ) u_staging (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .wr_valid_i(stg_wr_valid),
      .wr_data_i (stg_wr_data),
      .full_o    (stg_full),
      .empty_o   (stg_empty),
      .level_o   (stg_level),
      .rd_valid_o(stg_rd_valid),
      .rd_data_o (stg_rd_data),
      .rd_pop_i  (stg_pop)
  );

  // The feed checks each record's age, rebuilds its full timestamp and holds the flush until
  // staging and the feed are empty.
  cedar_record_feed u_feed (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .stg_valid_i     (stg_rd_valid),
      .stg_data_i      (stg_rd_data),
      .stg_pop_o       (stg_pop),
      .gap_pop_o       (gap_pop),
      .gap_count_i     (gap_count),
      .timestamp_i     (timestamp),
      .merge_drop_inc_i(merge_drops),
      .drop_inc_o      (drop_inc),
      .flush_req_i     (flush_req),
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
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .rec_valid_i    (rec_valid),
      .rec_word_i     (rec_word),
      .rec_first_i    (rec_first),
      .rec_len_i      (rec_len),
      .rec_ts_i       (rec_ts),
      .rec_drops_i    (rec_drops),
      .rec_ready_o    (rec_ready),
      .timestamp_i    (timestamp),
      .strobe_i       (strobe),
      .stream_start_i (stream_start),
      .stream_blocks_i(stream_blocks),
      .flush_req_i    (wr_flush_req),
      .flush_done_o   (flush_done),
      .streaming_o    (streaming),
      .ring_full_o    (ring_full),
      .block_exposed_o(block_exposed),
      .block_irq_o    (block_irq_o),
      .mem_req_o      (master_req[ARB_WRITER]),
      .mem_rsp_i      (master_rsp[ARB_WRITER])
  );

  cedar_mem_arbiter #(
      .MASTERS  (ARB_MASTERS),
      .MAX_READS(int'(CFG.max_reads)),
      .req_t    (req_t),
      .rsp_t    (rsp_t)
  ) u_arbiter (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .m_req_i    (master_req),
      .m_rsp_o    (master_rsp),
      .port_req_o (port_req),
      .port_rsp_i (port_rsp),
      .proto_err_o(proto_err)
  );

  assign mem_req_o = port_req.req;
  assign mem_we_o = port_req.we;
  assign mem_addr_o = port_req.addr;
  assign mem_wdata_o = port_req.wdata;
  assign port_rsp.gnt = mem_gnt_i;
  assign port_rsp.rvalid = mem_rvalid_i;
  assign port_rsp.rdata = mem_rdata_i;

  // ---------------------------------------------------------------------------------------
  // Command controller, its register master port and the SPI master
  // ---------------------------------------------------------------------------------------
  reg_req_t                   reg_req;
  reg_rsp_t                   reg_rsp;
  logic                       spi_start;
  logic     [SPI_FRAME_W-1:0] spi_frame;
  logic                       spi_busy;
  logic                       spi_done;
  logic     [            7:0] spi_rdata;

  cedar_cmd_ctrl #(
      .CFG      (CFG),
      .req_t    (req_t),
      .rsp_t    (rsp_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_cmd_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .mem_req_o        (master_req[ARB_CMD]),
      .mem_rsp_i        (master_rsp[ARB_CMD]),
      .reg_req_o        (reg_req),
      .reg_rsp_i        (reg_rsp),
      .doorbell_i       (doorbell_sync),
      .reply_irq_o      (reply_irq_o),
      .spi_start_o      (spi_start),
      .spi_frame_o      (spi_frame),
      .spi_busy_i       (spi_busy),
      .spi_done_i       (spi_done),
      .spi_rdata_i      (spi_rdata),
      .bank_wr_valid_o  (bank_wr_valid),
      .bank_wr_o        (bank_wr),
      .bank_busy_i      (bank_busy),
      .bank_applied_i   (bank_applied),
      .bank_applied_ts_i(bank_applied_ts),
      .run_o            (run),
      .capture_i        (capture),
      .capture_ts_i     (capture_ts),
      .capture_run_i    (capture_run),
      .stream_start_o   (stream_start),
      .stream_blocks_o  (stream_blocks),
      .streaming_i      (streaming),
      .flush_req_o      (flush_req),
      .flush_done_i     (flush_done),
      .ring_full_i      (ring_full),
      .merge_empty_i    (merge_empty),
      .sample_done_i    (dp_out_valid),
      .rec_emitted_i    (dp_rec_valid_vec),
      .drop_inc_i       (drop_inc),
      .block_exposed_i  (block_exposed),
      .proto_err_i      (proto_err)
  );

  // The register port is synchronous to clk_i; its outputs come from controller registers.
  assign reg_sel_o      = reg_req.sel;
  assign reg_enable_o   = reg_req.enable;
  assign reg_write_o    = reg_req.write;
  assign reg_addr_o     = reg_req.addr;
  assign reg_wdata_o    = reg_req.wdata;
  assign reg_rsp.ready  = reg_ready_i;
  assign reg_rsp.rdata  = reg_rdata_i;
  assign reg_rsp.slverr = reg_slverr_i;

  cedar_spi_master #(
      .CFG(CFG)
  ) u_spi (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .start_i    (spi_start),
      .frame_i    (spi_frame),
      .busy_o     (spi_busy),
      .done_o     (spi_done),
      .rdata_o    (spi_rdata),
      .sclk_o     (spi_sclk_o),
      .cs_no      (spi_cs_no),
      .sdio_o     (spi_sdio_o),
      .sdio_oe_o  (spi_sdio_oe_o),
      .sdio_sync_i(sdio_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  localparam logic [MEM_ADDR_W-1:0] PRODUCER_ADDR = CFG.ctrl_base + PRODUCER_OFFSET;
  localparam logic [MEM_ADDR_W-1:0] CONSUMER_ADDR = CFG.ctrl_base + CONSUMER_OFFSET;
  localparam int unsigned RING_WORDS = int'(CFG.ring_blocks) * BLOCK_WORDS;

  logic port_accept;
  logic reply_header_accept;
  logic producer_accept;
  logic [MEM_ADDR_W-1:0] reply_offset;
  logic [MEM_ADDR_W-1:0] mailbox_offset;
  logic [MEM_ADDR_W-1:0] ring_offset;
  logic in_reply_area;
  logic in_mailbox;
  logic in_ring;
  logic reply_irq_prev_q;
  logic block_irq_prev_q;
  logic reply_announce_q;
  logic block_announce_q;
  logic reply_irq_rise;
  logic block_irq_rise;
  logic [NDP-1:0][SLOT_W-1:0] bank_wr_slot_q;

  assign port_accept = mem_req_o && mem_gnt_i;
  assign reply_header_accept = port_accept && mem_we_o && mem_addr_o == CFG.reply_base;
  assign producer_accept = port_accept && mem_we_o && mem_addr_o == PRODUCER_ADDR;
  // Offsets wrap modulo the address space, so one compare per area bounds it on both sides.
  assign reply_offset = mem_addr_o - CFG.reply_base;
  assign mailbox_offset = mem_addr_o - CFG.mailbox_base;
  assign ring_offset = mem_addr_o - CFG.ring_base;
  assign in_reply_area = reply_offset < MEM_ADDR_W'(REPLY_WORDS);
  assign in_mailbox = mailbox_offset < MEM_ADDR_W'(MAILBOX_WORDS);
  assign in_ring = 32'(ring_offset) < RING_WORDS;
  assign reply_irq_rise = reply_irq_o && !reply_irq_prev_q;
  assign block_irq_rise = block_irq_o && !block_irq_prev_q;

  // An interrupt edge consumes the granted write it announces; the next edge needs a new one.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      reply_irq_prev_q <= 1'b0;
      block_irq_prev_q <= 1'b0;
      reply_announce_q <= 1'b0;
      block_announce_q <= 1'b0;
      bank_wr_slot_q   <= '0;
    end else begin
      reply_irq_prev_q <= reply_irq_o;
      block_irq_prev_q <= block_irq_o;
      reply_announce_q <= reply_header_accept || (reply_announce_q && !reply_irq_rise);
      block_announce_q <= producer_accept || (block_announce_q && !block_irq_rise);
      for (int dp = 0; dp < NDP; dp++) begin
        if (bank_wr_valid[dp]) begin
          bank_wr_slot_q[dp] <= bank_wr.channel[SLOT_W-1:0];
        end
      end
    end
  end

  // Memory port: a request is never withdrawn and holds its fields until granted.
  assert property (@(posedge clk_i) disable iff (!rst_n)
      mem_req_o && !mem_gnt_i |=> mem_req_o && $stable(
      {mem_we_o, mem_addr_o, mem_wdata_o}
  ))
  else $error("memory request changed before its grant");

  // Memory map: the chip reads only the mailbox and the consumer index, and writes only the
  // reply area, the producer index and the ring.
  assert property (@(posedge clk_i) disable iff (!rst_n)
      mem_req_o && !mem_we_o |-> in_mailbox || mem_addr_o == CONSUMER_ADDR)
  else $error("read outside the mailbox and the consumer index");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      mem_req_o && mem_we_o |-> in_reply_area || mem_addr_o == PRODUCER_ADDR || in_ring)
  else $error("write outside the reply area, the producer index and the ring");

  // Interrupts: each rising edge follows the granted write it announces (reply header,
  // producer index), and that write is announced within two cycles.
  assert property (@(posedge clk_i) disable iff (!rst_n) reply_irq_rise |-> reply_announce_q)
  else $error("reply_irq_o rose without a granted reply-header write");

  assert property (@(posedge clk_i) disable iff (!rst_n) block_irq_rise |-> block_announce_q)
  else $error("block_irq_o rose without a granted producer-index write");

  assert property (@(posedge clk_i) disable iff (!rst_n) reply_header_accept |=> reply_irq_o)
  else $error("granted reply header not announced");

  assert property (@(posedge clk_i) disable iff (!rst_n) producer_accept |-> ##[1:2] block_irq_o)
  else $error("granted producer-index write not announced");

  // A coefficient or channel-configuration switch is reported for the slot that was written.
  for (genvar dp = 0; dp < NDP; dp++) begin : gen_applied_check
    assert property (@(posedge clk_i) disable iff (!rst_n)
        bank_applied[dp] |-> bank_applied_slot[dp] == bank_wr_slot_q[dp])
    else $error("bank switch reported for a slot that was not written");
  end

  // The merge and the writer agree on the gap FIFO: never popped empty.
  assert property (@(posedge clk_i) disable iff (!rst_n) gap_pop |-> !gap_empty)
  else $error("gap FIFO popped while empty");

  // All datapaths run in step, so datapath 0's slot stands for every datapath's.
  for (genvar dp = 1; dp < NDP; dp++) begin : gen_step_check
    assert property (@(posedge clk_i) disable iff (!rst_n)
        dp_out_tick[dp] == dp_out_tick[0] && dp_out_slot[dp] == dp_out_slot[0])
    else $error("datapaths out of step");
  end

  // Staging pops only a shown record; its empty flag agrees with the read side.
  assert property (@(posedge clk_i) disable iff (!rst_n) stg_pop |-> stg_rd_valid)
  else $error("staging popped with no record shown");

  assert property (@(posedge clk_i) disable iff (!rst_n) stg_empty |-> !stg_rd_valid)
  else $error("staging empty while it shows a record");

  assert property (@(posedge clk_i) disable iff (!rst_n)
      32'(stg_level) <= 32'(CFG.staging_depth)
      && (stg_full == (32'(stg_level) == 32'(CFG.staging_depth))))
  else $error("staging level out of range or full flag wrong");

  // The strobe marks phase 3, the cycle whose closing edge is the capture edge.
  assert property (@(posedge clk_i) disable iff (!rst_n) strobe |-> phase == SLOT_W'(3))
  else $error("strobe outside phase 3");

endmodule
