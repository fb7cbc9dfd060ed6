// cedar_tmr_store: triple-redundant configuration store. WORDS x 32 bits in three copies of
// flip-flops, written together through the register port, read and output as the bitwise
// majority, and repaired by a scrubber that counts its corrections and computes a CRC-32 of
// the voted image per pass. Its own control state is triplicated and corrects itself.
module cedar_tmr_store #(
    parameter  cedar_tmr_pkg::tmr_cfg_t CFG       = cedar_tmr_pkg::TMR_CFG_DEFAULT,
    parameter  type                     reg_req_t = cedar_pkg::reg_req_t,
    parameter  type                     reg_rsp_t = cedar_pkg::reg_rsp_t,
    localparam int unsigned             WORDS     = int'(CFG.words),
    localparam int unsigned             WORD_W    = cedar_tmr_pkg::WORD_W
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  reg_req_t                         reg_req_i,
    output reg_rsp_t                         reg_rsp_o,
    output logic     [WORDS-1:0][WORD_W-1:0] image_o,
    output logic                             irq_o
);

  import cedar_tmr_pkg::*;

  localparam int unsigned ADDR_W = WORD_ADDR_W;

  if (WORDS < 1 || WORDS > MAX_WORDS) begin : gen_words_check
    $error("cedar_tmr_store: CFG.words must be 1..128");
  end

  logic rst_sync_n;

  cedar_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  logic                     wr_en;
  logic    [    ADDR_W-1:0] wr_addr;
  logic    [    WORD_W-1:0] wr_data;
  logic                     inj_en;
  logic    [           1:0] inj_copy;
  logic    [    ADDR_W-1:0] inj_addr;
  logic    [    WORD_W-1:0] inj_mask;
  logic    [    ADDR_W-1:0] rd_addr;
  logic    [    WORD_W-1:0] rd_data;
  logic    [INTERVAL_W-1:0] interval;
  logic                     restart;
  logic                     scrub_en;
  logic    [    ADDR_W-1:0] scrub_addr;
  logic    [    WORD_W-1:0] scrub_word;
  logic    [    COPIES-1:0] scrub_disagree;
  logic                     scrub_blocked;
  status_t                  status;
  logic                     correction;

  cedar_tmr_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .irq_o       (irq_o),
      .wr_en_o     (wr_en),
      .wr_addr_o   (wr_addr),
      .wr_data_o   (wr_data),
      .inj_en_o    (inj_en),
      .inj_copy_o  (inj_copy),
      .inj_addr_o  (inj_addr),
      .inj_mask_o  (inj_mask),
      .rd_addr_o   (rd_addr),
      .rd_data_i   (rd_data),
      .interval_o  (interval),
      .restart_o   (restart),
      .scrub_addr_i(scrub_addr),
      .status_i    (status),
      .correction_i(correction)
  );

  cedar_tmr_copies #(
      .CFG(CFG)
  ) u_copies (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .wr_en_i         (wr_en),
      .wr_addr_i       (wr_addr),
      .wr_data_i       (wr_data),
      .inj_en_i        (inj_en),
      .inj_copy_i      (inj_copy),
      .inj_addr_i      (inj_addr),
      .inj_mask_i      (inj_mask),
      .rd_addr_i       (rd_addr),
      .rd_data_o       (rd_data),
      .scrub_en_i      (scrub_en),
      .scrub_addr_i    (scrub_addr),
      .scrub_word_o    (scrub_word),
      .scrub_disagree_o(scrub_disagree),
      .scrub_blocked_o (scrub_blocked),
      .image_o         (image_o)
  );

  cedar_tmr_scrubber #(
      .CFG(CFG)
  ) u_scrub (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .interval_i      (interval),
      .restart_i       (restart),
      .store_write_i   (wr_en),
      .scrub_en_o      (scrub_en),
      .scrub_addr_o    (scrub_addr),
      .scrub_word_i    (scrub_word),
      .scrub_disagree_i(scrub_disagree),
      .scrub_blocked_i (scrub_blocked),
      .status_o        (status),
      .correction_o    (correction)
  );

  // Outputs are known once the block is out of reset, whatever the power-up state.
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) !$isunknown(
      {reg_rsp_o, irq_o, image_o}
  ))
  else $error("cedar_tmr_store: unknown output after reset");
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) reg_rsp_o.slverr |-> reg_rsp_o.ready)
  else $error("cedar_tmr_store: slverr without ready");

endmodule
