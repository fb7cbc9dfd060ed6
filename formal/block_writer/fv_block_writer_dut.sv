// fv_block_writer_dut: cedar_block_writer as cedar_daq uses it, with a two-block ring and short
// poll interval, interrupt pulse and flush timeout, read without its assertions. Shows the
// harness the writer's sequencing registers for the induction's helper invariants.
`default_nettype none

module fv_block_writer_dut
  import cedar_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         rec_valid_i,
    input  logic       [ MEM_DATA_W-1:0] rec_word_i,
    input  logic                         rec_first_i,
    input  logic       [  REC_LEN_W-1:0] rec_len_i,
    input  timestamp_t                   rec_ts_i,
    input  logic       [GAP_COUNT_W-1:0] rec_drops_i,
    output logic                         rec_ready_o,
    input  timestamp_t                   timestamp_i,
    input  logic                         strobe_i,
    input  logic                         stream_start_i,
    input  logic       [           31:0] stream_blocks_i,
    input  logic                         flush_req_i,
    output logic                         flush_done_o,
    output logic                         streaming_o,
    output logic                         ring_full_o,
    output logic                         block_exposed_o,
    output logic                         block_irq_o,
    output mem_req_t                     mem_req_o,
    input  mem_rsp_t                     mem_rsp_i,
    // Sequencing registers.
    output logic       [            3:0] state_o,
    output logic       [            9:0] widx_o,
    output logic                         req_payload_o,
    output logic                         req_expose_o,
    output logic       [           13:0] slot_hi_o,
    output logic       [           31:0] prod_o,
    output logic       [           31:0] prod_next_o,
    output logic       [           31:0] cons_o,
    output logic                         slot_free_o,
    output logic                         ring_stale_o,
    output logic       [            7:0] irq_count_o
);

  // Two slots make the slot wrap; poll interval, pulse length and timeout only stretch waits.
  function automatic writer_cfg_t formal_cfg();
    cfg_t cfg = CFG_DEFAULT;
    cfg.ring_blocks      = 9'd2;
    cfg.poll_interval    = 16'd2;
    cfg.irq_pulse_cycles = 8'd3;
    cfg.flush_timeout    = 32'd5;
    return daq_writer_cfg(cfg);
  endfunction
  localparam writer_cfg_t WCFG = formal_cfg();

  cedar_block_writer #(
      .WCFG(WCFG)
  ) u_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_valid_i    (rec_valid_i),
      .rec_word_i     (rec_word_i),
      .rec_first_i    (rec_first_i),
      .rec_len_i      (rec_len_i),
      .rec_ts_i       (rec_ts_i),
      .rec_drops_i    (rec_drops_i),
      .rec_ready_o    (rec_ready_o),
      .timestamp_i    (timestamp_i),
      .strobe_i       (strobe_i),
      .stream_start_i (stream_start_i),
      .stream_blocks_i(stream_blocks_i),
      .flush_req_i    (flush_req_i),
      .flush_done_o   (flush_done_o),
      .streaming_o    (streaming_o),
      .ring_full_o    (ring_full_o),
      .block_exposed_o(block_exposed_o),
      .block_irq_o    (block_irq_o),
      .mem_req_o      (mem_req_o),
      .mem_rsp_i      (mem_rsp_i)
  );

  assign state_o       = u_writer.state_q;
  assign widx_o        = u_writer.widx_q;
  assign req_payload_o = u_writer.req_payload_q;
  assign req_expose_o  = u_writer.req_expose_q;
  assign slot_hi_o     = u_writer.slot_hi_q;
  assign prod_o        = u_writer.prod_q;
  assign prod_next_o   = u_writer.prod_next_q;
  assign cons_o        = u_writer.cons_q;
  assign slot_free_o   = u_writer.slot_free_q;
  assign ring_stale_o  = u_writer.ring_stale_q;
  assign irq_count_o   = u_writer.irq_count_q;

endmodule

`default_nettype wire
