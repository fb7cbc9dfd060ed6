// cedar_tmr_regs: register port of the configuration store. Captures the request in the
// setup cycle, executes it in the first access cycle and answers in the second from
// registers; holds the control registers, the interrupt and the fault-injection sequence,
// all triplicated (cedar_tmr_state).
module cedar_tmr_regs #(
    parameter  cedar_tmr_pkg::tmr_cfg_t CFG        = cedar_tmr_pkg::TMR_CFG_DEFAULT,
    parameter  type                     reg_req_t  = cedar_pkg::reg_req_t,
    parameter  type                     reg_rsp_t  = cedar_pkg::reg_rsp_t,
    localparam int unsigned             WORDS      = int'(CFG.words),
    localparam int unsigned             ADDR_W     = cedar_tmr_pkg::WORD_ADDR_W,
    localparam int unsigned             WORD_W     = cedar_tmr_pkg::WORD_W,
    localparam int unsigned             INTERVAL_W = cedar_tmr_pkg::INTERVAL_W
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  reg_req_t                                reg_req_i,
    output reg_rsp_t                                reg_rsp_o,
    output logic                                    irq_o,
    // Store: register write, fault injection, register read (combinational vote).
    output logic                                    wr_en_o,
    output logic                   [    ADDR_W-1:0] wr_addr_o,
    output logic                   [    WORD_W-1:0] wr_data_o,
    output logic                                    inj_en_o,
    output logic                   [           1:0] inj_copy_o,
    output logic                   [    ADDR_W-1:0] inj_addr_o,
    output logic                   [    WORD_W-1:0] inj_mask_o,
    output logic                   [    ADDR_W-1:0] rd_addr_o,
    input  logic                   [    WORD_W-1:0] rd_data_i,
    // Scrubber.
    output logic                   [INTERVAL_W-1:0] interval_o,
    output logic                                    restart_o,
    input  logic                   [    ADDR_W-1:0] scrub_addr_i,
    input  cedar_tmr_pkg::status_t                  status_i,
    input  logic                                    correction_i
);

  import cedar_tmr_pkg::*;

  localparam logic [31:0] ID_VALUE = {
    cedar_pkg::BLOCK_ID_MAGIC, cedar_pkg::BLOCK_TYPE_TMR, cedar_pkg::BLOCK_VERSION_1_0
  };
  localparam ctrl_t CTRL_RESET = '{
      interval: CFG.scrub_interval_reset,
      irq_mask: 1'b1,
      irq_pending: 1'b0,
      inj_state: INJ_IDLE,
      inj_mask: '0
  };

  // The store's words fill the upper half of the map: the low seven address bits index them.
  if (REG_WORD_BASE != 8'h80) begin : gen_word_base_check
    $error("cedar_tmr_regs: the store words must start at 0x80");
  end

  xfer_t xfer_q;
  xfer_t xfer_d;
  ctrl_t ctrl_q;
  ctrl_t ctrl_d;

  // ---------------------------------------------------------------------------------------
  // Setup cycle: capture the request (no logic between the port and the copies)
  // ---------------------------------------------------------------------------------------
  logic  setup;
  logic  access;

  assign setup  = reg_req_i.sel && !reg_req_i.enable;
  assign access = reg_req_i.sel && reg_req_i.enable;

  always_comb begin
    xfer_d          = xfer_q;
    xfer_d.captured = setup;
    if (setup) begin
      xfer_d.write = reg_req_i.write;
      xfer_d.addr  = reg_req_i.addr[cedar_pkg::REG_ADDR_W-1:0];
      xfer_d.wdata = reg_req_i.wdata;
    end
  end

  // ---------------------------------------------------------------------------------------
  // First access cycle: decode and execute the captured request
  // ---------------------------------------------------------------------------------------
  logic                 exec;
  logic          [ 7:0] addr;
  logic          [31:0] wdata;
  logic                 in_words;
  logic                 is_word;
  logic                 mapped;
  logic                 read_only;
  logic                 bad_value;
  logic          [31:0] read_data;
  logic                 error;
  logic                 write_ok;
  inj_fire_reg_t        fire;

  assign exec    = xfer_q.captured && access;
  assign addr    = xfer_q.addr;
  assign wdata   = xfer_q.wdata;
  assign fire    = wdata;
  assign in_words = (addr >= REG_WORD_BASE);
  assign is_word = in_words && (32'(addr[ADDR_W-1:0]) < WORDS);

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    bad_value = 1'b0;
    read_data = '0;
    if (in_words) begin
      mapped    = is_word;
      read_data = rd_data_i;
    end else begin
      case (addr)
        cedar_pkg::REG_ID_ADDR: begin
          read_only = 1'b1;
          read_data = ID_VALUE;
        end
        REG_PARAMS: begin
          read_only = 1'b1;
          read_data = 32'(CFG.words);
        end
        REG_SCRUB_INTERVAL: begin
          read_data = 32'(ctrl_q.interval);
          bad_value = (wdata[31:INTERVAL_W] != '0);
        end
        REG_IRQ_MASK: begin
          read_data = 32'(ctrl_q.irq_mask);
          bad_value = (wdata[31:1] != '0);
        end
        REG_IRQ_STATUS: begin
          read_data = 32'(ctrl_q.irq_pending);
          bad_value = (wdata[31:1] != '0);
        end
        REG_STATUS: begin
          read_only = 1'b1;
          read_data = {
            17'd0, scrub_addr_i, 4'd0, ctrl_q.inj_state, status_i.pass_dirty, ctrl_q.interval != '0
          };
        end
        REG_CORRECTIONS_0: begin
          read_only = 1'b1;
          read_data = status_i.corrections[0];
        end
        REG_CORRECTIONS_1: begin
          read_only = 1'b1;
          read_data = status_i.corrections[1];
        end
        REG_CORRECTIONS_2: begin
          read_only = 1'b1;
          read_data = status_i.corrections[2];
        end
        REG_LAST_CORRECTION: begin
          read_only = 1'b1;
          read_data = {
            status_i.last_corr.valid,
            20'd0,
            status_i.last_corr.copies,
            1'b0,
            status_i.last_corr.addr
          };
        end
        REG_PASS_COUNT: begin
          read_only = 1'b1;
          read_data = status_i.pass_count;
        end
        REG_PASS_CRC: begin
          read_only = 1'b1;
          read_data = status_i.pass_crc;
        end
        REG_INJ_KEY: read_data = 32'(ctrl_q.inj_state);
        REG_INJ_MASK: begin
          read_data = ctrl_q.inj_mask;
          bad_value = (ctrl_q.inj_state == INJ_IDLE);
        end
        REG_INJ_FIRE: begin
          read_data = '0;
          bad_value = (ctrl_q.inj_state != INJ_LOADED) || (fire.zero_high != '0) ||
              fire.zero_mid || (32'(fire.copy) >= COPIES) || (32'(fire.addr) >= WORDS);
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  assign error    = !mapped || (xfer_q.write && (read_only || bad_value));
  assign write_ok = exec && xfer_q.write && !error;

  // ---------------------------------------------------------------------------------------
  // Control registers, interrupt, injector
  // ---------------------------------------------------------------------------------------
  logic irq_clear;

  assign irq_clear = write_ok && (addr == REG_IRQ_STATUS) && wdata[0];

  always_comb begin
    ctrl_d = ctrl_q;
    // A correction in the cycle of a clear stays pending.
    ctrl_d.irq_pending = (ctrl_q.irq_pending && !irq_clear) || correction_i;
    if (write_ok) begin
      // Any accepted write outside the sequence disarms the injector.
      ctrl_d.inj_state = INJ_IDLE;
      case (addr)
        REG_SCRUB_INTERVAL: ctrl_d.interval = wdata[INTERVAL_W-1:0];
        REG_IRQ_MASK: ctrl_d.irq_mask = wdata[0];
        REG_INJ_KEY: ctrl_d.inj_state = (wdata == TMR_INJECT_KEY) ? INJ_ARMED : INJ_IDLE;
        REG_INJ_MASK: begin
          ctrl_d.inj_mask  = wdata;
          ctrl_d.inj_state = INJ_LOADED;
        end
        default: ;
      endcase
    end
  end

  assign wr_en_o    = write_ok && is_word;
  assign wr_addr_o  = addr[ADDR_W-1:0];
  assign wr_data_o  = wdata;
  assign inj_en_o   = write_ok && (addr == REG_INJ_FIRE);
  assign inj_copy_o = fire.copy;
  assign inj_addr_o = fire.addr;
  assign inj_mask_o = ctrl_q.inj_mask;
  assign rd_addr_o  = addr[ADDR_W-1:0];
  assign interval_o = ctrl_q.interval;
  assign restart_o  = write_ok && (addr == REG_SCRUB_INTERVAL);

  // ---------------------------------------------------------------------------------------
  // Triplicated registers
  // ---------------------------------------------------------------------------------------
  cedar_tmr_state #(
      .WIDTH      ($bits(xfer_t)),
      .RESET_VALUE('0)
  ) u_xfer (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (xfer_d),
      .q_o   (xfer_q)
  );

  cedar_tmr_state #(
      .WIDTH      ($bits(ctrl_t)),
      .RESET_VALUE(CTRL_RESET)
  ) u_ctrl (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ctrl_d),
      .q_o   (ctrl_q)
  );

  // ---------------------------------------------------------------------------------------
  // Output registers, reloaded every cycle from voted state
  // ---------------------------------------------------------------------------------------
  logic        ready_q;
  logic [31:0] rdata_q;
  logic        slverr_q;
  logic        irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      rdata_q  <= '0;
      slverr_q <= 1'b0;
      irq_q    <= 1'b0;
    end else begin
      ready_q  <= exec;
      rdata_q  <= (exec && !xfer_q.write && !error) ? read_data : '0;
      slverr_q <= exec && error;
      irq_q    <= ctrl_q.irq_pending && !ctrl_q.irq_mask;
    end
  end

  always_comb begin
    reg_rsp_o        = '0;
    reg_rsp_o.ready  = ready_q;
    reg_rsp_o.rdata  = rdata_q;
    reg_rsp_o.slverr = slverr_q;
  end

  assign irq_o = irq_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // A master may abandon a transfer after its setup cycle: the captured request is dropped
  // unexecuted, with no effect on the store or the control registers and no answer.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xfer_q.captured && !access |-> !wr_en_o && !inj_en_o && !restart_o ##1 !reg_rsp_o.ready)
  else $error("cedar_tmr_regs: abandoned setup executed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      xfer_q.captured && !access |=> ctrl_q.interval == $past(
      ctrl_q.interval
  ) && ctrl_q.irq_mask == $past(
      ctrl_q.irq_mask
  ) && ctrl_q.inj_state == $past(
      ctrl_q.inj_state
  ) && ctrl_q.inj_mask == $past(
      ctrl_q.inj_mask
  ))
  else $error("cedar_tmr_regs: abandoned setup changed a control register");
  // The master's side: the request holds still until ready.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access && !reg_rsp_o.ready |=> access && $stable(
      reg_req_i.write
  ) && $stable(
      reg_req_i.addr
  ) && $stable(
      reg_req_i.wdata
  ))
  else $error("cedar_tmr_regs: request changed before ready");

  // The slave's side: ready in the second access cycle, for one cycle, only in an access;
  // slverr and read data only with ready.
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup ##1 access |=> reg_rsp_o.ready)
  else $error("cedar_tmr_regs: no ready in the second access cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_o.ready |-> access)
  else $error("cedar_tmr_regs: ready outside an access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_o.ready |=> !reg_rsp_o.ready)
  else $error("cedar_tmr_regs: ready longer than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reg_rsp_o.ready |-> !reg_rsp_o.slverr && reg_rsp_o.rdata == '0)
  else $error("cedar_tmr_regs: response fields without ready");

  // A failed access changes nothing: no store write, no injection, no control change.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec && error |-> !wr_en_o && !inj_en_o && !restart_o)
  else $error("cedar_tmr_regs: failed access acted on the store");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec && error |=> ctrl_q.interval == $past(
      ctrl_q.interval
  ) && ctrl_q.irq_mask == $past(
      ctrl_q.irq_mask
  ) && ctrl_q.inj_state == $past(
      ctrl_q.inj_state
  ) && ctrl_q.inj_mask == $past(
      ctrl_q.inj_mask
  ))
  else $error("cedar_tmr_regs: failed access changed a control register");

  // An injection fires only from the loaded state, and returns to idle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_en_o |-> ctrl_q.inj_state == INJ_LOADED)
  else $error("cedar_tmr_regs: injection without the keyed sequence");
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_en_o |=> ctrl_q.inj_state == INJ_IDLE)
  else $error("cedar_tmr_regs: injector still armed after firing");

  // The interrupt follows the pending bit and the mask.
  assert property (@(posedge clk_i) disable iff (!rst_ni) correction_i |=> ctrl_q.irq_pending)
  else $error("cedar_tmr_regs: correction left no pending interrupt");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> irq_o == $past(
      ctrl_q.irq_pending && !ctrl_q.irq_mask
  ))
  else $error("cedar_tmr_regs: irq_o does not follow pending and mask");

endmodule
