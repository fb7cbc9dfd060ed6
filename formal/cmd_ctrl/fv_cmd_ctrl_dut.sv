// fv_cmd_ctrl_dut: cedar_cmd_ctrl for one datapath (four channels), two reads in flight and a
// two-cycle reply pulse, read without its assertions. Also brings out, by hierarchical
// reference, the doorbell's held flag and overrun event.
`default_nettype none

module fv_cmd_ctrl_dut
  import cedar_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output mem_req_t                      mem_req_o,
    input  mem_rsp_t                      mem_rsp_i,
    output reg_req_t                      reg_req_o,
    input  reg_rsp_t                      reg_rsp_i,
    input  logic                          doorbell_i,
    output logic                          reply_irq_o,
    output logic                          spi_start_o,
    output logic       [ SPI_FRAME_W-1:0] spi_frame_o,
    input  logic                          spi_busy_i,
    input  logic                          spi_done_i,
    input  logic       [             7:0] spi_rdata_i,
    output logic                          bank_wr_valid_o,
    output bank_wr_t                      bank_wr_o,
    input  logic       [SLOTS_PER_DP-1:0] bank_busy_i,
    input  logic                          bank_applied_i,
    input  timestamp_t                    bank_applied_ts_i,
    output logic                          run_o,
    input  logic                          capture_i,
    input  timestamp_t                    capture_ts_i,
    input  logic                          capture_run_i,
    output logic                          stream_start_o,
    output logic       [            31:0] stream_blocks_o,
    input  logic                          streaming_i,
    output logic                          flush_req_o,
    input  logic                          flush_done_i,
    input  logic                          ring_full_i,
    input  logic                          merge_empty_i,
    input  logic                          sample_done_i,
    input  logic                          rec_emitted_i,
    input  logic       [             2:0] drop_inc_i,
    input  logic                          block_exposed_i,
    input  logic                          proto_err_i,
    output logic                          doorbell_held_o,
    output logic                          doorbell_overrun_o
);

  // One datapath is enough for the sequencing; a short pulse and two reads keep waits short.
  function automatic cfg_t formal_cfg();
    cfg_t cfg = CFG_DEFAULT;
    cfg.channels         = 5'd4;
    cfg.max_reads        = 3'd2;
    cfg.irq_pulse_cycles = 8'd2;
    return cfg;
  endfunction
  localparam cfg_t CFG = formal_cfg();

  cedar_cmd_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mem_req_o        (mem_req_o),
      .mem_rsp_i        (mem_rsp_i),
      .reg_req_o        (reg_req_o),
      .reg_rsp_i        (reg_rsp_i),
      .doorbell_i       (doorbell_i),
      .reply_irq_o      (reply_irq_o),
      .spi_start_o      (spi_start_o),
      .spi_frame_o      (spi_frame_o),
      .spi_busy_i       (spi_busy_i),
      .spi_done_i       (spi_done_i),
      .spi_rdata_i      (spi_rdata_i),
      .bank_wr_valid_o  (bank_wr_valid_o),
      .bank_wr_o        (bank_wr_o),
      .bank_busy_i      (bank_busy_i),
      .bank_applied_i   (bank_applied_i),
      .bank_applied_ts_i(bank_applied_ts_i),
      .run_o            (run_o),
      .capture_i        (capture_i),
      .capture_ts_i     (capture_ts_i),
      .capture_run_i    (capture_run_i),
      .stream_start_o   (stream_start_o),
      .stream_blocks_o  (stream_blocks_o),
      .streaming_i      (streaming_i),
      .flush_req_o      (flush_req_o),
      .flush_done_i     (flush_done_i),
      .ring_full_i      (ring_full_i),
      .merge_empty_i    (merge_empty_i),
      .sample_done_i    (sample_done_i),
      .rec_emitted_i    (rec_emitted_i),
      .drop_inc_i       (drop_inc_i),
      .block_exposed_i  (block_exposed_i),
      .proto_err_i      (proto_err_i)
  );

  assign doorbell_held_o    = u_ctrl.doorbell_held_q;
  assign doorbell_overrun_o = u_ctrl.doorbell_overrun;

endmodule

`default_nettype wire
