// cedar_cmd_ctrl: command controller. Takes the doorbell, fetches and validates the mailbox
// command, executes it (echo, stream, spi, coefficient and channel banks, run, stop, status,
// register access on the companions' register port), writes the reply payload and then its
// header, and pulses the reply interrupt. Also keeps the status counters.
module cedar_cmd_ctrl
  import cedar_pkg::*;
#(
    parameter  cfg_t        CFG       = CFG_DEFAULT,
    parameter  type         req_t     = mem_req_t,
    parameter  type         rsp_t     = mem_rsp_t,
    parameter  type         reg_req_t = cedar_pkg::reg_req_t,
    parameter  type         reg_rsp_t = cedar_pkg::reg_rsp_t,
    localparam int unsigned NDP       = (int'(CFG.channels) + SLOTS_PER_DP - 1) / SLOTS_PER_DP
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // memory master
    output req_t                                           mem_req_o,
    input  rsp_t                                           mem_rsp_i,
    // register master (opcode 0x09)
    output reg_req_t                                       reg_req_o,
    input  reg_rsp_t                                       reg_rsp_i,
    // doorbell (synchronized) and reply interrupt
    input  logic                                           doorbell_i,
    output logic                                           reply_irq_o,
    // SPI master
    output logic                                           spi_start_o,
    output logic       [SPI_FRAME_W-1:0]                   spi_frame_o,
    input  logic                                           spi_busy_i,
    input  logic                                           spi_done_i,
    input  logic       [            7:0]                   spi_rdata_i,
    // shadow-bank writes into the datapaths
    output logic       [        NDP-1:0]                   bank_wr_valid_o,
    output bank_wr_t                                       bank_wr_o,
    input  logic       [        NDP-1:0][SLOTS_PER_DP-1:0] bank_busy_i,
    input  logic       [        NDP-1:0]                   bank_applied_i,
    input  timestamp_t [        NDP-1:0]                   bank_applied_ts_i,
    // run flag and the capture report
    output logic                                           run_o,
    input  logic                                           capture_i,
    input  timestamp_t                                     capture_ts_i,
    input  logic                                           capture_run_i,
    // block writer
    output logic                                           stream_start_o,
    output logic       [           31:0]                   stream_blocks_o,
    input  logic                                           streaming_i,
    output logic                                           flush_req_o,
    input  logic                                           flush_done_i,
    input  logic                                           ring_full_i,
    // record merge
    input  logic                                           merge_empty_i,
    // counter events
    input  logic       [        NDP-1:0]                   sample_done_i,
    input  logic       [        NDP-1:0]                   rec_emitted_i,
    input  logic       [            2:0]                   drop_inc_i,
    input  logic                                           block_exposed_i,
    input  logic                                           proto_err_i
);

  // ---------------------------------------------------------------------------------------
  // Parameters and elaboration checks
  // ---------------------------------------------------------------------------------------
  localparam int unsigned WORD_W = MEM_DATA_W;
  localparam int unsigned INDEX_W = 4;  // mailbox and reply word index, 0 .. 15
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned SAMPLES_W = 48;
  // The 48-bit sample counter adds in two segments so no carry chain exceeds 24 bits.
  localparam int unsigned SAMPLES_SEG_W = SAMPLES_W / 2;
  localparam int unsigned INC_W = 3;  // up to four events per cycle
  localparam int unsigned OUTSTANDING_W = 3;
  localparam int unsigned DP_SEL_W = CHANNEL_W - SLOT_W;
  // One more sample period after DP_LATENCY covers a registered record-merge input and its
  // empty flag, so no record of the last running period is still on its way.
  localparam int unsigned DRAIN_MARGIN_CYCLES = SLOTS_PER_DP;
  localparam int unsigned DRAIN_CYCLES = DP_LATENCY + DRAIN_MARGIN_CYCLES;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam int unsigned IRQ_W = 8;
  localparam logic [MEM_ADDR_W-1:0] MAILBOX_BASE = CFG.mailbox_base;
  localparam logic [MEM_ADDR_W-1:0] REPLY_BASE = CFG.reply_base;
  localparam logic [INDEX_W-1:0] LEN_ERROR = INDEX_W'(1);
  localparam logic [INDEX_W-1:0] LEN_TIMESTAMP = INDEX_W'(2);
  localparam logic [INDEX_W-1:0] LEN_SPI_READ = INDEX_W'(1);
  localparam logic [INDEX_W-1:0] LEN_STATUS = INDEX_W'(STATUS_REPLY_WORDS);
  localparam logic [INDEX_W-1:0] LEN_REG_READ = INDEX_W'(1);
  localparam int unsigned REG_TIMEOUT_W = $clog2(REG_TIMEOUT_CYCLES);
  // Status reply words, payload index (word 1 of the table is index 0).
  localparam int unsigned SW_SAMPLES_LOW = 0;
  localparam int unsigned SW_SAMPLES_HIGH = 1;
  localparam int unsigned SW_RECORDS = 2;
  localparam int unsigned SW_DROPS = 3;
  localparam int unsigned SW_BLOCKS = 4;
  localparam int unsigned SW_CMD_ERRORS = 5;
  localparam int unsigned SW_OVERRUNS = 6;
  localparam int unsigned SW_PROTO_ERRORS = 7;
  localparam int unsigned SW_STATE = 8;

  if (CFG.channels < 5'd1 || CFG.channels > 5'(MAX_CHANNELS)) begin : gen_channels_check
    $error("cedar_cmd_ctrl: channels must be 1 .. 16");
  end
  if (CFG.max_reads < 3'd1 || CFG.max_reads > 3'(MAX_READS_LIMIT)) begin : gen_reads_check
    $error("cedar_cmd_ctrl: max_reads must be 1 .. 4");
  end
  if (REG_TIMEOUT_CYCLES < 2) begin : gen_reg_timeout_check
    $error("cedar_cmd_ctrl: REG_TIMEOUT_CYCLES must be at least 2");
  end
  if (CFG.irq_pulse_cycles == 8'd0) begin : gen_irq_check
    $error("cedar_cmd_ctrl: irq_pulse_cycles must be 1 .. 255");
  end
  if (CFG.presel_adc == CFG.presel_clk || CFG.presel_adc == CFG.presel_dac ||
      CFG.presel_clk == CFG.presel_dac) begin : gen_presel_check
    $error("cedar_cmd_ctrl: preselection bytes must be distinct");
  end
  if (!(int'(CFG.reply_base) >= int'(CFG.mailbox_base) + MAILBOX_WORDS ||
        int'(CFG.mailbox_base) >= int'(CFG.reply_base) + REPLY_WORDS)) begin : gen_area_check
    $error("cedar_cmd_ctrl: mailbox and reply areas overlap");
  end
  if (int'(CFG.mailbox_base) + MAILBOX_WORDS > (1 << MEM_ADDR_W) ||
      int'(CFG.reply_base) + REPLY_WORDS > (1 << MEM_ADDR_W)) begin : gen_top_check
    $error("cedar_cmd_ctrl: mailbox or reply area beyond the address space");
  end

  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    S_IDLE,
    S_CMD_READ,       // read of mailbox word 0 waiting for grant
    S_CMD_WAIT,       // waiting for the command word
    S_VALIDATE,       // sync, length, opcode, length for the opcode
    S_ARG_FETCH,      // argument reads, pipelined
    S_DISPATCH,       // refusal checks, start of execution
    S_SPI_START,
    S_SPI_WAIT,
    S_BANK_WAIT,      // channel bank still busy with a previous write
    S_BANK_APPLY,     // write presented, waiting for the switching sample
    S_RUN_WAIT,       // waiting for the first running capture
    S_STOP_CAPTURE,   // waiting for the first stopped capture
    S_STOP_DRAIN,     // datapath latency
    S_STOP_MERGE,     // waiting for the record merge to empty
    S_STOP_FLUSH,     // waiting for the block writer's flush
    S_STATUS_SNAP,    // counter snapshot
    S_REG_SETUP,      // register transfer, setup cycle
    S_REG_ACCESS,     // register transfer, access phase until ready or the timeout
    S_REPLY_START,
    S_REPLY_PAYLOAD,
    S_REPLY_HEADER,
    S_REPLY_IRQ       // interrupt pulse of the reply in progress
  } state_e;

  state_e                                            state_q;
  cmd_word_t                                         cmd_q;
  status_e                                           status_q;
  logic        [      INDEX_W-1:0]                   len_q;
  logic        [      INDEX_W-1:0]                   word_idx_q;
  logic        [       WORD_W-1:0]                   data_q              [MAX_ARGS];

  // Memory request registers.
  logic                                              req_q;
  logic                                              we_q;
  logic        [   MEM_ADDR_W-1:0]                   addr_q;
  logic        [       WORD_W-1:0]                   wdata_q;
  logic        [      INDEX_W-1:0]                   rd_issued_q;
  logic        [      INDEX_W-1:0]                   rd_received_q;
  logic        [OUTSTANDING_W-1:0]                   rd_outstanding_q;

  // Doorbell and interrupt.
  logic                                              doorbell_prev_q;
  logic                                              doorbell_held_q;
  logic                                              irq_q;
  logic        [        IRQ_W-1:0]                   irq_count_q;

  // Control outputs.
  logic                                              run_q;
  logic                                              spi_start_q;
  logic                                              stream_start_q;
  logic                                              flush_req_q;
  logic        [          NDP-1:0]                   bank_wr_valid_q;
  bank_wr_t                                          bank_wr_q;
  logic        [      DRAIN_W-1:0]                   drain_count_q;

  // Register master port: the request fields are the argument words in data_q.
  logic                                              reg_sel_q;
  logic                                              reg_enable_q;
  logic        [REG_TIMEOUT_W-1:0]                   reg_timeout_q;

  // Status counters.
  logic        [        INC_W-1:0]                   sample_inc_q;
  logic        [SAMPLES_SEG_W-1:0]                   samples_low_q;
  logic        [SAMPLES_SEG_W-1:0]                   samples_high_q;
  logic                                              samples_carry_q;
  logic                                              samples_sat_q;
  logic        [        INC_W-1:0]                   record_inc_q;
  logic        [        INC_W-1:0]                   drop_inc_q;
  logic        [      COUNT_W-1:0]                   records_q;
  logic        [      COUNT_W-1:0]                   drops_q;
  logic        [      COUNT_W-1:0]                   blocks_q;
  logic        [      COUNT_W-1:0]                   cmd_errors_q;
  logic        [      COUNT_W-1:0]                   overruns_q;
  logic        [      COUNT_W-1:0]                   proto_errors_q;
  logic                                              proto_seen_q;
  logic                                              cmd_error_q;

  // Combinational helpers.
  logic                                              mem_gnt;
  logic                                              mem_rvalid;
  logic        [       WORD_W-1:0]                   mem_rdata;
  logic                                              accept;
  logic                                              doorbell_rise;
  logic                                              doorbell_take;
  logic                                              doorbell_overrun;
  logic                                              header_accept;
  logic                                              opcode_known;
  logic                                              opcode_any_length;
  logic        [              7:0]                   opcode_args;
  status_e                                           validate_status;
  logic        [      INDEX_W-1:0]                   nargs;
  logic        [      INDEX_W-1:0]                   rd_issued_next;
  logic        [OUTSTANDING_W-1:0]                   rd_outstanding_next;
  logic                                              rd_more;
  logic        [              7:0]                   presel;
  logic                                              presel_known;
  logic                                              channel_ok;
  bank_wr_t                                          bank_wr_next;
  logic        [     DP_SEL_W-1:0]                   bank_dp;
  logic        [MAX_DATAPATHS-1:0][SLOTS_PER_DP-1:0] busy_all;
  logic        [MAX_DATAPATHS-1:0]                   applied_all;
  timestamp_t  [MAX_DATAPATHS-1:0]                   applied_ts_all;
  logic                                              bank_busy_sel;
  logic                                              bank_applied_sel;
  timestamp_t                                        bank_applied_ts_sel;
  logic                                              run_capture;
  logic                                              stop_capture;
  logic                                              snapshot_ok;
  reply_word_t                                       header;
  logic        [       WORD_W-1:0]                   state_word;
  logic        [    SAMPLES_W-1:0]                   samples_value;
  logic                                              reg_ready;
  logic                                              reg_write;

  // ---------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------
  function automatic logic [COUNT_W-1:0] sat_add(input logic [COUNT_W-1:0] value,
                                                 input logic [INC_W-1:0] increment);
    logic [COUNT_W:0] sum;
    sum = {1'b0, value} + (COUNT_W + 1)'(increment);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  function automatic logic [COUNT_W-1:0] sat_inc(input logic [COUNT_W-1:0] value,
                                                 input logic event_i);
    return (event_i && value != '1) ? value + COUNT_W'(1'b1) : value;
  endfunction

  function automatic logic [INC_W-1:0] count_ones(input logic [NDP-1:0] bits);
    logic [INC_W-1:0] count;
    count = '0;
    for (int dp = 0; dp < NDP; dp++) begin
      count = count + INC_W'(bits[dp]);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Memory port and doorbell
  // ---------------------------------------------------------------------------------------
  assign mem_gnt       = mem_rsp_i.gnt;
  assign mem_rvalid    = mem_rsp_i.rvalid;
  assign mem_rdata     = mem_rsp_i.rdata;
  assign accept        = req_q && mem_gnt;
  assign header_accept = (state_q == S_REPLY_HEADER) && accept;

  always_comb begin
    mem_req_o       = '0;
    mem_req_o.req   = req_q;
    mem_req_o.we    = we_q;
    mem_req_o.addr  = addr_q;
    mem_req_o.wdata = wdata_q;
  end

  // Register transfer: write, address and write data come straight from the argument words,
  // which stay unchanged from the setup cycle to the end of the access phase.
  assign reg_write = data_q[0][REG_ARG_WRITE_BIT];
  // The response counts only in access cycles, so a ready after the timeout is ignored.
  assign reg_ready = (state_q == S_REG_ACCESS) && reg_rsp_i.ready;

  always_comb begin
    reg_req_o        = '0;
    reg_req_o.sel    = reg_sel_q;
    reg_req_o.enable = reg_enable_q;
    reg_req_o.write  = reg_write;
    reg_req_o.addr   = data_q[0][REG_BUS_ADDR_W-1:0];
    reg_req_o.wdata  = data_q[1];
  end

  // One edge is held while a command executes; a further one is an overrun.
  assign doorbell_rise    = doorbell_i && !doorbell_prev_q;
  assign doorbell_take    = (state_q == S_IDLE) && doorbell_held_q;
  assign doorbell_overrun = doorbell_rise && doorbell_held_q && !doorbell_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doorbell_prev_q <= 1'b0;
      doorbell_held_q <= 1'b0;
    end else begin
      doorbell_prev_q <= doorbell_i;
      doorbell_held_q <= (doorbell_held_q && !doorbell_take) || doorbell_rise;
    end
  end

  // The interrupt starts the cycle after the header write is granted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q       <= 1'b0;
      irq_count_q <= '0;
    end else if (header_accept) begin
      irq_q       <= 1'b1;
      irq_count_q <= CFG.irq_pulse_cycles - IRQ_W'(1);
    end else if (irq_q) begin
      if (irq_count_q == '0) begin
        irq_q <= 1'b0;
      end else begin
        irq_count_q <= irq_count_q - IRQ_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------
  always_comb begin
    opcode_known      = 1'b1;
    opcode_any_length = 1'b0;
    opcode_args       = '0;
    case (cmd_q.opcode)
      OP_ECHO:     opcode_any_length = 1'b1;
      OP_STREAM:   opcode_args = ARGS_STREAM;
      OP_SPI:      opcode_args = ARGS_SPI;
      OP_COEF:     opcode_args = ARGS_COEF;
      OP_RUN:      opcode_args = ARGS_RUN;
      OP_STOP:     opcode_args = ARGS_STOP;
      OP_STATUS:   opcode_args = ARGS_STATUS;
      OP_CHAN_CFG: opcode_args = ARGS_CHAN_CFG;
      OP_REG:      opcode_args = ARGS_REG;
      default:     opcode_known = 1'b0;
    endcase
  end

  // The first failing check, in the specification's order, gives the error.
  always_comb begin
    if (cmd_q.sync != CMD_SYNC) begin
      validate_status = ST_ERR_SYNC;
    end else if (cmd_q.length > 8'(MAX_ARGS)) begin
      validate_status = ST_ERR_LENGTH;
    end else if (!opcode_known) begin
      validate_status = ST_ERR_OPCODE;
    end else if (!opcode_any_length && cmd_q.length != opcode_args) begin
      validate_status = ST_ERR_ARGS;
    end else begin
      validate_status = ST_OK;
    end
  end

  // Valid only after validation, which bounds the length to MAX_ARGS.
  assign nargs = cmd_q.length[INDEX_W-1:0];

  // Argument reads: a new read is presented only while fewer than max_reads are in flight.
  assign rd_issued_next = rd_issued_q + INDEX_W'(accept);
  assign rd_outstanding_next = rd_outstanding_q + OUTSTANDING_W'(accept) -
      OUTSTANDING_W'(mem_rvalid);
  assign rd_more = (rd_issued_next < nargs) && (rd_outstanding_next < CFG.max_reads);

  // Refusal checks on the argument words.
  assign presel = data_q[0][SPI_FRAME_W-1-:8];
  assign presel_known = (presel == CFG.presel_adc) || (presel == CFG.presel_clk) ||
      (presel == CFG.presel_dac);
  assign channel_ok = (data_q[0] < WORD_W'(CFG.channels));

  // Bank write, fields above their width ignored; the unused half of the struct is zero.
  always_comb begin
    bank_wr_next         = '0;
    bank_wr_next.channel = data_q[0][CHANNEL_W-1:0];
    if (cmd_q.opcode == OP_CHAN_CFG) begin
      bank_wr_next.bank        = BANK_CHAN;
      bank_wr_next.cfg         = chan_cfg_t'(data_q[1]);
      bank_wr_next.cfg.rsvd_hi = '0;
      bank_wr_next.cfg.rsvd_lo = '0;
    end else begin
      bank_wr_next.bank           = BANK_COEF;
      bank_wr_next.coef.k1        = data_q[1][COEF_W-1:0];
      bank_wr_next.coef.k2        = data_q[2][COEF_W-1:0];
      bank_wr_next.coef.threshold = data_q[3][SAMPLE_W-1:0];
    end
  end

  // Datapath inputs padded to the full four datapaths, so a channel indexes them directly.
  always_comb begin
    busy_all                = '0;
    applied_all             = '0;
    applied_ts_all          = '0;
    busy_all[NDP-1:0]       = bank_busy_i;
    applied_all[NDP-1:0]    = bank_applied_i;
    applied_ts_all[NDP-1:0] = bank_applied_ts_i;
  end

  assign bank_dp             = bank_wr_q.channel[CHANNEL_W-1:SLOT_W];
  assign bank_busy_sel       = busy_all[bank_dp][bank_wr_q.channel[SLOT_W-1:0]];
  assign bank_applied_sel    = applied_all[bank_dp];
  assign bank_applied_ts_sel = applied_ts_all[bank_dp];

  assign run_capture         = capture_i && capture_run_i;
  assign stop_capture        = capture_i && !capture_run_i;

  // The two sample-counter segments are coherent whenever no carry is on its way.
  assign snapshot_ok         = !samples_carry_q;
  assign samples_value       = samples_sat_q ? '1 : {samples_high_q, samples_low_q};

  always_comb begin
    state_word                       = '0;
    state_word[STATE_RUNNING]        = run_q;
    state_word[STATE_STREAMING]      = streaming_i;
    state_word[STATE_PROTOCOL_ERROR] = proto_seen_q;
    state_word[STATE_RING_FULL]      = ring_full_i;
  end

  always_comb begin
    header        = '0;
    header.status = status_q;
    header.tag    = cmd_q.tag;
    header.length = 8'(len_q);
    header.opcode = cmd_q.opcode;
  end

  // ---------------------------------------------------------------------------------------
  // Command sequencer
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= S_IDLE;
      cmd_q            <= '0;
      status_q         <= ST_OK;
      len_q            <= '0;
      word_idx_q       <= '0;
      req_q            <= 1'b0;
      we_q             <= 1'b0;
      addr_q           <= '0;
      wdata_q          <= '0;
      rd_issued_q      <= '0;
      rd_received_q    <= '0;
      rd_outstanding_q <= '0;
      run_q            <= 1'b0;
      bank_wr_q        <= '0;
      drain_count_q    <= '0;
      reg_sel_q        <= 1'b0;
      reg_enable_q     <= 1'b0;
      reg_timeout_q    <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (doorbell_take) begin
            req_q   <= 1'b1;
            we_q    <= 1'b0;
            addr_q  <= MAILBOX_BASE;
            state_q <= S_CMD_READ;
          end
        end
        S_CMD_READ: begin
          if (accept) begin
            req_q   <= 1'b0;
            state_q <= S_CMD_WAIT;
          end
        end
        S_CMD_WAIT: begin
          if (mem_rvalid) begin
            cmd_q   <= cmd_word_t'(mem_rdata);
            state_q <= S_VALIDATE;
          end
        end
        S_VALIDATE: begin
          status_q <= validate_status;
          if (validate_status != ST_OK) begin
            len_q   <= LEN_ERROR;
            state_q <= S_REPLY_START;
          end else if (nargs == '0) begin
            state_q <= S_DISPATCH;
          end else begin
            req_q            <= 1'b1;
            we_q             <= 1'b0;
            addr_q           <= MAILBOX_BASE + MEM_ADDR_W'(1);
            rd_issued_q      <= '0;
            rd_received_q    <= '0;
            rd_outstanding_q <= '0;
            state_q          <= S_ARG_FETCH;
          end
        end
        S_ARG_FETCH: begin
          if (accept) begin
            addr_q <= addr_q + MEM_ADDR_W'(1);
          end
          rd_issued_q      <= rd_issued_next;
          rd_outstanding_q <= rd_outstanding_next;
          // A presented request is held until its grant.
          req_q            <= (req_q && !mem_gnt) || rd_more;
          if (mem_rvalid) begin
            rd_received_q <= rd_received_q + INDEX_W'(1);
            if (rd_received_q == nargs - INDEX_W'(1)) begin
              state_q <= S_DISPATCH;
            end
          end
        end
        S_DISPATCH: begin
          status_q <= ST_OK;
          len_q    <= '0;
          state_q  <= S_REPLY_START;
          case (cmd_q.opcode)
            OP_ECHO: begin
              len_q <= nargs;
            end
            OP_STREAM: begin
              if (run_q || streaming_i) begin
                status_q <= ST_REFUSED_BUSY;
              end
            end
            OP_SPI: begin
              if (!presel_known) begin
                status_q <= ST_REFUSED_DEVICE;
              end else begin
                state_q <= S_SPI_START;
              end
            end
            OP_COEF, OP_CHAN_CFG: begin
              if (!channel_ok) begin
                status_q <= ST_REFUSED_CHANNEL;
              end else begin
                bank_wr_q <= bank_wr_next;
                state_q   <= S_BANK_WAIT;
              end
            end
            OP_RUN: begin
              if (streaming_i) begin
                status_q <= ST_REFUSED_BUSY;
              end else begin
                run_q   <= 1'b1;
                state_q <= S_RUN_WAIT;
              end
            end
            OP_STOP: begin
              run_q   <= 1'b0;
              state_q <= S_STOP_CAPTURE;
            end
            OP_STATUS: begin
              state_q <= S_STATUS_SNAP;
            end
            OP_REG: begin
              reg_sel_q <= 1'b1;
              state_q   <= S_REG_SETUP;
            end
            default: begin
              // Validation lets no other opcode through.
              status_q <= ST_ERR_OPCODE;
            end
          endcase
        end
        S_SPI_START: begin
          if (!spi_busy_i) begin
            state_q <= S_SPI_WAIT;
          end
        end
        S_SPI_WAIT: begin
          if (spi_done_i) begin
            len_q   <= data_q[0][SPI_READ_BIT] ? LEN_SPI_READ : '0;
            state_q <= S_REPLY_START;
          end
        end
        S_BANK_WAIT: begin
          if (!bank_busy_sel) begin
            state_q <= S_BANK_APPLY;
          end
        end
        S_BANK_APPLY: begin
          if (bank_applied_sel) begin
            len_q   <= LEN_TIMESTAMP;
            state_q <= S_REPLY_START;
          end
        end
        S_RUN_WAIT: begin
          if (run_capture) begin
            len_q   <= LEN_TIMESTAMP;
            state_q <= S_REPLY_START;
          end
        end
        S_STOP_CAPTURE: begin
          if (stop_capture) begin
            drain_count_q <= DRAIN_W'(DRAIN_CYCLES - 1);
            state_q       <= S_STOP_DRAIN;
          end
        end
        S_STOP_DRAIN: begin
          if (drain_count_q == '0) begin
            state_q <= S_STOP_MERGE;
          end else begin
            drain_count_q <= drain_count_q - DRAIN_W'(1);
          end
        end
        S_STOP_MERGE: begin
          if (merge_empty_i) begin
            state_q <= S_STOP_FLUSH;
          end
        end
        S_STOP_FLUSH: begin
          if (flush_done_i) begin
            len_q   <= LEN_TIMESTAMP;
            state_q <= S_REPLY_START;
          end
        end
        S_STATUS_SNAP: begin
          if (snapshot_ok) begin
            len_q   <= LEN_STATUS;
            state_q <= S_REPLY_START;
          end
        end
        S_REG_SETUP: begin
          reg_enable_q  <= 1'b1;
          reg_timeout_q <= REG_TIMEOUT_W'(REG_TIMEOUT_CYCLES - 1);
          state_q       <= S_REG_ACCESS;
        end
        S_REG_ACCESS: begin
          // Dispatch left ST_OK and no payload; a ready in the last allowed cycle still counts.
          if (reg_ready) begin
            reg_sel_q    <= 1'b0;
            reg_enable_q <= 1'b0;
            state_q      <= S_REPLY_START;
            if (reg_rsp_i.slverr) begin
              status_q <= ST_REG_SLVERR;
            end else if (!reg_write) begin
              len_q <= LEN_REG_READ;
            end
          end else if (reg_timeout_q == '0) begin
            reg_sel_q    <= 1'b0;
            reg_enable_q <= 1'b0;
            status_q     <= ST_REG_TIMEOUT;
            state_q      <= S_REPLY_START;
          end else begin
            reg_timeout_q <= reg_timeout_q - REG_TIMEOUT_W'(1);
          end
        end
        S_REPLY_START: begin
          req_q      <= 1'b1;
          we_q       <= 1'b1;
          word_idx_q <= '0;
          if (len_q != '0) begin
            addr_q  <= REPLY_BASE + MEM_ADDR_W'(1);
            wdata_q <= data_q[0];
            state_q <= S_REPLY_PAYLOAD;
          end else begin
            addr_q  <= REPLY_BASE;
            wdata_q <= header;
            state_q <= S_REPLY_HEADER;
          end
        end
        S_REPLY_PAYLOAD: begin
          if (accept) begin
            if (word_idx_q == len_q - INDEX_W'(1)) begin
              addr_q  <= REPLY_BASE;
              wdata_q <= header;
              state_q <= S_REPLY_HEADER;
            end else begin
              addr_q     <= addr_q + MEM_ADDR_W'(1);
              wdata_q    <= data_q[word_idx_q+INDEX_W'(1)];
              word_idx_q <= word_idx_q + INDEX_W'(1);
            end
          end
        end
        S_REPLY_HEADER: begin
          if (accept) begin
            req_q   <= 1'b0;
            we_q    <= 1'b0;
            state_q <= S_REPLY_IRQ;
          end
        end
        S_REPLY_IRQ: begin
          // The next command waits for the end of this pulse, so every reply has its own.
          if (irq_q && irq_count_q == '0) begin
            state_q <= S_IDLE;
          end
        end
        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // Single-cycle strobes to the other units, all from registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spi_start_q     <= 1'b0;
      stream_start_q  <= 1'b0;
      flush_req_q     <= 1'b0;
      bank_wr_valid_q <= '0;
    end else begin
      spi_start_q <= (state_q == S_SPI_START) && !spi_busy_i;
      stream_start_q <= (state_q == S_DISPATCH) && (cmd_q.opcode == OP_STREAM) && !run_q &&
          !streaming_i;
      flush_req_q <= (state_q == S_STOP_MERGE) && merge_empty_i;
      for (int dp = 0; dp < NDP; dp++) begin
        bank_wr_valid_q[dp] <= (state_q == S_BANK_WAIT) && !bank_busy_sel &&
            (bank_dp == DP_SEL_W'(dp));
      end
    end
  end

  // Argument words, later overwritten by the reply payload.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int word = 0; word < MAX_ARGS; word++) begin
        data_q[word] <= '0;
      end
    end else begin
      case (state_q)
        S_VALIDATE: begin
          if (validate_status != ST_OK) begin
            data_q[0] <= cmd_q;
          end
        end
        S_ARG_FETCH: begin
          if (mem_rvalid) begin
            data_q[rd_received_q] <= mem_rdata;
          end
        end
        S_SPI_WAIT: begin
          if (spi_done_i && data_q[0][SPI_READ_BIT]) begin
            data_q[0] <= WORD_W'(spi_rdata_i);
          end
        end
        S_BANK_APPLY: begin
          if (bank_applied_sel) begin
            data_q[0] <= bank_applied_ts_sel[WORD_W-1:0];
            data_q[1] <= WORD_W'(bank_applied_ts_sel[TS_W-1:WORD_W]);
          end
        end
        S_RUN_WAIT: begin
          if (run_capture) begin
            data_q[0] <= capture_ts_i[WORD_W-1:0];
            data_q[1] <= WORD_W'(capture_ts_i[TS_W-1:WORD_W]);
          end
        end
        S_STOP_CAPTURE: begin
          if (stop_capture) begin
            data_q[0] <= capture_ts_i[WORD_W-1:0];
            data_q[1] <= WORD_W'(capture_ts_i[TS_W-1:WORD_W]);
          end
        end
        S_REG_ACCESS: begin
          if (reg_ready && !reg_rsp_i.slverr && !reg_write) begin
            data_q[0] <= reg_rsp_i.rdata;
          end
        end
        S_STATUS_SNAP: begin
          if (snapshot_ok) begin
            data_q[SW_SAMPLES_LOW]  <= samples_value[WORD_W-1:0];
            data_q[SW_SAMPLES_HIGH] <= WORD_W'(samples_value[SAMPLES_W-1:WORD_W]);
            data_q[SW_RECORDS]      <= records_q;
            data_q[SW_DROPS]        <= drops_q;
            data_q[SW_BLOCKS]       <= blocks_q;
            data_q[SW_CMD_ERRORS]   <= cmd_errors_q;
            data_q[SW_OVERRUNS]     <= overruns_q;
            data_q[SW_PROTO_ERRORS] <= proto_errors_q;
            data_q[SW_STATE]        <= state_word;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Status counters, all saturating
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_inc_q    <= '0;
      samples_low_q   <= '0;
      samples_high_q  <= '0;
      samples_carry_q <= 1'b0;
      samples_sat_q   <= 1'b0;
    end else begin
      sample_inc_q <= count_ones(sample_done_i);
      if (samples_sat_q) begin
        samples_carry_q <= 1'b0;
      end else begin
        {samples_carry_q, samples_low_q} <= {1'b0, samples_low_q} +
            (SAMPLES_SEG_W + 1)'(sample_inc_q);
        if (samples_carry_q) begin
          if (samples_high_q == '1) begin
            samples_sat_q <= 1'b1;
          end else begin
            samples_high_q <= samples_high_q + SAMPLES_SEG_W'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_inc_q   <= '0;
      drop_inc_q     <= '0;
      cmd_error_q    <= 1'b0;
      records_q      <= '0;
      drops_q        <= '0;
      blocks_q       <= '0;
      cmd_errors_q   <= '0;
      overruns_q     <= '0;
      proto_errors_q <= '0;
      proto_seen_q   <= 1'b0;
    end else begin
      record_inc_q   <= count_ones(rec_emitted_i);
      drop_inc_q     <= drop_inc_i;
      // The grant comes late from the port; registering the event keeps it off the carry
      // chain of the counter.
      cmd_error_q    <= header_accept && status_q != ST_OK;
      records_q      <= sat_add(records_q, record_inc_q);
      drops_q        <= sat_add(drops_q, drop_inc_q);
      blocks_q       <= sat_inc(blocks_q, block_exposed_i);
      cmd_errors_q   <= sat_inc(cmd_errors_q, cmd_error_q);
      overruns_q     <= sat_inc(overruns_q, doorbell_overrun);
      proto_errors_q <= sat_inc(proto_errors_q, proto_err_i);
      proto_seen_q   <= proto_seen_q || proto_err_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign reply_irq_o     = irq_q;
  assign spi_start_o     = spi_start_q;
  assign spi_frame_o     = data_q[0][SPI_FRAME_W-1:0];
  assign bank_wr_valid_o = bank_wr_valid_q;
  assign bank_wr_o       = bank_wr_q;
  assign run_o           = run_q;
  assign stream_start_o  = stream_start_q;
  assign stream_blocks_o = data_q[0];
  assign flush_req_o     = flush_req_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------

  // Bookkeeping, mostly from the memory port alone: reads in flight, the command open
  // between its mailbox fetch and its reply header, the payload words written for it, and
  // whether it started a SPI frame; plus last cycle's request, state and interrupt.
  logic                            check_open_q;
  logic                            check_spi_started_q;
  logic                            check_waiting_q;
  req_t                            check_req_q;
  state_e                          check_state_q;
  logic                            check_irq_q;
  logic                            check_header_q;
  logic                            check_word0_q;
  cmd_word_t                       check_cmd_q;
  logic        [        INDEX_W:0] check_payload_q;
  logic        [OUTSTANDING_W-1:0] check_reads_q;
  logic                            check_cmd_fetch;
  logic                            check_payload_write;
  logic                            check_header_write;
  reply_word_t                     check_header_word;

  assign check_cmd_fetch = mem_req_o.req && mem_rsp_i.gnt && !mem_req_o.we &&
      mem_req_o.addr == MAILBOX_BASE;
  assign check_header_write = mem_req_o.req && mem_rsp_i.gnt && mem_req_o.we &&
      mem_req_o.addr == REPLY_BASE;
  assign check_header_word = reply_word_t'(mem_req_o.wdata);
  assign check_payload_write = mem_req_o.req && mem_rsp_i.gnt && mem_req_o.we &&
      mem_req_o.addr != REPLY_BASE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_open_q        <= 1'b0;
      check_spi_started_q <= 1'b0;
      check_waiting_q     <= 1'b0;
      check_req_q         <= '0;
      check_state_q       <= S_IDLE;
      check_irq_q         <= 1'b0;
      check_header_q      <= 1'b0;
      check_word0_q       <= 1'b0;
      check_cmd_q         <= '0;
      check_payload_q     <= '0;
      check_reads_q       <= '0;
    end else begin
      check_waiting_q <= mem_req_o.req && !mem_rsp_i.gnt;
      check_req_q     <= mem_req_o;
      check_state_q   <= state_q;
      check_irq_q     <= reply_irq_o;
      check_header_q  <= check_header_write;
      if (check_header_write) begin
        check_spi_started_q <= 1'b0;
      end else if (spi_start_o) begin
        check_spi_started_q <= 1'b1;
      end
      check_reads_q <= check_reads_q +
          OUTSTANDING_W'(mem_req_o.req && mem_rsp_i.gnt && !mem_req_o.we) -
          OUTSTANDING_W'(mem_rsp_i.rvalid);
      // The first response after the mailbox fetch is the command word.
      if (check_cmd_fetch) begin
        check_word0_q <= 1'b1;
      end else if (mem_rsp_i.rvalid) begin
        check_word0_q <= 1'b0;
      end
      if (check_word0_q && mem_rsp_i.rvalid) begin
        check_cmd_q <= cmd_word_t'(mem_rsp_i.rdata);
      end
      if (check_cmd_fetch) begin
        check_open_q <= 1'b1;
      end else if (check_header_write) begin
        check_open_q <= 1'b0;
      end
      if (check_header_write) begin
        check_payload_q <= '0;
      end else if (check_payload_write) begin
        check_payload_q <= check_payload_q + (INDEX_W + 1)'(1);
      end
    end
  end

`ifndef FORMAL
  // Simulation forms, with messages; FORMAL defined leaves the one-expression forms below.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {state_q, req_q, irq_q, run_q, spi_start_q, flush_req_q, stream_start_q, reg_sel_q, reg_enable_q}
  ) && !$isunknown(
      bank_wr_valid_q
  ))
  else $error("cedar_cmd_ctrl: unknown control state");

  // Memory requests are held unchanged until granted.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_waiting_q |-> mem_req_o.req && mem_req_o == check_req_q)
  else $error("cedar_cmd_ctrl: memory request changed before its grant");

  // The controller never has more reads in flight than max_reads, and no response arrives
  // without a read.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_reads_q <= CFG.max_reads && !(mem_rsp_i.rvalid && check_reads_q == '0))
  else $error("cedar_cmd_ctrl: read limit exceeded or response without a read");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_o.req && !mem_req_o.we |-> check_reads_q < CFG.max_reads)
  else $error("cedar_cmd_ctrl: read presented at the read limit");

  // One command in execution at a time: no mailbox fetch before the previous reply.
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_cmd_fetch |-> !check_open_q)
  else $error("cedar_cmd_ctrl: command fetched while another executes");
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_header_write |-> check_open_q)
  else $error("cedar_cmd_ctrl: reply header without a command");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_state_q == S_IDLE && state_q != S_IDLE |-> state_q == S_CMD_READ)
  else $error("cedar_cmd_ctrl: execution started without a fetch");

  // The reply header goes last: every payload word in order before it, as many as it says.
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_payload_write |->
      mem_req_o.addr == REPLY_BASE + MEM_ADDR_W'(check_payload_q) + MEM_ADDR_W'(1) &&
      check_payload_q < (INDEX_W + 1)'(MAX_ARGS))
  else $error("cedar_cmd_ctrl: reply payload written out of order");
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_header_write |->
      check_header_word.length == 8'(check_payload_q))
  else $error("cedar_cmd_ctrl: reply header before its payload");
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_header_write |->
      check_header_word.tag == check_cmd_q.tag && check_header_word.opcode == check_cmd_q.opcode &&
      check_header_word.status <= ST_REG_TIMEOUT)
  else $error("cedar_cmd_ctrl: reply header does not answer the fetched command");
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_header_write |->
      (check_cmd_q.sync == CMD_SYNC || check_header_word.status == ST_ERR_SYNC) &&
      (check_cmd_q.sync != CMD_SYNC || check_cmd_q.length <= 8'(MAX_ARGS) ||
       check_header_word.status == ST_ERR_LENGTH))
  else $error("cedar_cmd_ctrl: bad sync or length not answered with its error");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reply_irq_o && !check_irq_q |-> check_header_q)
  else $error("cedar_cmd_ctrl: reply interrupt without a header write");

  // Bank writes go to one in-range channel whose bank is not busy.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_wr_valid_o))
  else $error("cedar_cmd_ctrl: bank write to more than one datapath");
  for (genvar dp = 0; dp < NDP; dp++) begin : gen_bank_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_wr_valid_o[dp] |->
        !bank_busy_i[dp][bank_wr_o.channel[SLOT_W-1:0]] &&
        bank_wr_o.channel[CHANNEL_W-1:SLOT_W] == DP_SEL_W'(dp) &&
        5'(bank_wr_o.channel) < CFG.channels)
    else $error("cedar_cmd_ctrl: bank write to a busy or absent channel");
  end

  // The SPI master starts only when idle, and only for a known preselection byte.
  assert property (@(posedge clk_i) disable iff (!rst_ni) spi_start_o |-> !spi_busy_i)
  else $error("cedar_cmd_ctrl: SPI start while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) spi_start_o |->
      spi_frame_o[SPI_FRAME_W-1-:8] == CFG.presel_adc ||
      spi_frame_o[SPI_FRAME_W-1-:8] == CFG.presel_clk ||
      spi_frame_o[SPI_FRAME_W-1-:8] == CFG.presel_dac)
  else $error("cedar_cmd_ctrl: SPI start for a refused preselection byte");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_header_write && check_header_word.status == ST_REFUSED_DEVICE |->
      !check_spi_started_q && !spi_start_o)
  else $error("cedar_cmd_ctrl: SPI frame started for a refused command");

  // A flush is requested only once run is low and the record merge has drained.
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_req_o |-> !run_o)
  else $error("cedar_cmd_ctrl: flush requested while running");
`endif

  // Register master port, from the port alone: last cycle's request and ready, the access
  // cycles of the open transfer so far, and the outcome of the command's transfer. The
  // handshake properties are also written as one expression, the form a formal proof
  // through read_slang takes.
  localparam int unsigned CHECK_REG_CYCLES_W = REG_TIMEOUT_W + 1;
  localparam logic [CHECK_REG_CYCLES_W-1:0] CHECK_REG_LIMIT = CHECK_REG_CYCLES_W'(
      REG_TIMEOUT_CYCLES);

  reg_req_t                          check_reg_req_q;
  logic                              check_reg_ready_q;
  logic     [CHECK_REG_CYCLES_W-1:0] check_reg_cycles_q;
  logic                              check_reg_started_q;
  logic                              check_reg_timeout_q;
  logic                              check_reg_slverr_q;
  logic                              check_reg_write_q;
  logic     [            WORD_W-1:0] check_reg_rdata_q;
  logic                              check_reg_done_last;
  logic                              check_reg_open;
  logic                              check_reg_start;
  logic                              check_reg_same;
  logic                              check_reg_ok_read;

  // The transfer ended with last cycle: ready came, or it was the last allowed access cycle.
  assign check_reg_done_last = check_reg_req_q.sel && check_reg_req_q.enable &&
      (check_reg_ready_q || check_reg_cycles_q == CHECK_REG_LIMIT);
  assign check_reg_open = check_reg_req_q.sel && !check_reg_done_last;
  assign check_reg_start = reg_req_o.sel && !check_reg_open;
  assign check_reg_same = reg_req_o.write == check_reg_req_q.write &&
      reg_req_o.addr == check_reg_req_q.addr && reg_req_o.wdata == check_reg_req_q.wdata;
  // The write bit as the transfer presented it: after a read the argument word holds the data.
  assign check_reg_ok_read = check_reg_started_q && !check_reg_timeout_q && !check_reg_slverr_q &&
      !check_reg_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_reg_req_q     <= '0;
      check_reg_ready_q   <= 1'b0;
      check_reg_cycles_q  <= '0;
      check_reg_started_q <= 1'b0;
      check_reg_timeout_q <= 1'b0;
      check_reg_slverr_q  <= 1'b0;
      check_reg_write_q   <= 1'b0;
      check_reg_rdata_q   <= '0;
    end else begin
      check_reg_req_q <= reg_req_o;
      check_reg_ready_q <= reg_rsp_i.ready;
      check_reg_cycles_q <= reg_req_o.enable ? check_reg_cycles_q + CHECK_REG_CYCLES_W'(1) : '0;
      if (check_header_write) begin
        check_reg_started_q <= 1'b0;
      end else if (check_reg_start) begin
        check_reg_started_q <= 1'b1;
      end
      if (check_reg_start) begin
        check_reg_timeout_q <= 1'b0;
        check_reg_slverr_q  <= 1'b0;
        check_reg_write_q   <= reg_req_o.write;
      end else if (reg_req_o.sel && reg_req_o.enable) begin
        if (reg_rsp_i.ready) begin
          check_reg_slverr_q <= reg_rsp_i.slverr;
          check_reg_rdata_q  <= reg_rsp_i.rdata;
        end else if (check_reg_cycles_q == CHECK_REG_LIMIT - CHECK_REG_CYCLES_W'(1)) begin
          check_reg_timeout_q <= 1'b1;
        end
      end
    end
  end

`ifndef FORMAL
  // Enable only after a setup cycle, and only within the transfer that setup opened.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_req_o.enable |-> reg_req_o.sel && check_reg_open)
  else $error("cedar_cmd_ctrl: register access phase without a setup cycle");
  // The request is held unchanged from the setup cycle to ready or the timeout.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_reg_open |-> reg_req_o.sel && reg_req_o.enable && check_reg_same)
  else $error("cedar_cmd_ctrl: register request changed or withdrawn before ready");
  // No second transfer while one is open, none straight after, one per register command.
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_reg_done_last |-> !reg_req_o.sel)
  else $error("cedar_cmd_ctrl: register transfer not ended at ready or the timeout");
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_reg_start |->
      !check_reg_started_q && check_open_q && check_cmd_q.sync == CMD_SYNC &&
      check_cmd_q.opcode == OP_REG && check_cmd_q.length == ARGS_REG)
  else $error("cedar_cmd_ctrl: register transfer without its own register command");
  // The reply reports the transfer's outcome, with the read data as its one payload word.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_header_write && check_reg_started_q |->
      check_header_word.status == (check_reg_timeout_q ? ST_REG_TIMEOUT :
      check_reg_slverr_q ? ST_REG_SLVERR : ST_OK) &&
      check_header_word.length == (check_reg_ok_read ? 8'd1 : 8'd0))
  else $error("cedar_cmd_ctrl: register reply does not report the transfer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_header_write && !check_reg_started_q |->
      check_header_word.status != ST_REG_TIMEOUT && check_header_word.status != ST_REG_SLVERR)
  else $error("cedar_cmd_ctrl: register error status without a register transfer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_payload_write && check_reg_started_q |->
      check_reg_ok_read && mem_req_o.wdata == check_reg_rdata_q)
  else $error("cedar_cmd_ctrl: register read reply does not carry the read data");
`endif

  // Register handshake, one-expression forms, for simulation and for the formal proof.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reg_req_o.enable || (reg_req_o.sel && check_reg_open));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !check_reg_open || (reg_req_o.sel && reg_req_o.enable && check_reg_same));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !check_reg_done_last || !reg_req_o.sel);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !check_reg_start || (!check_reg_started_q && check_open_q &&
      check_cmd_q.sync == CMD_SYNC && check_cmd_q.opcode == OP_REG &&
      check_cmd_q.length == ARGS_REG));

  // Every doorbell edge starts a command (its mailbox fetch is presented), waits as the one
  // edge held, or is an overrun, the event the overrun counter counts: edges less fetches less
  // overruns (modulo 16) is the held edge. One expression over bookkeeping registers, for
  // simulation and for the formal proof.
  logic [3:0] check_rises_q;
  logic [3:0] check_fetches_q;
  logic [3:0] check_overruns_q;
  logic       check_doorbell_q;
  logic       check_fetch_start;
  logic [3:0] check_doorbell_left;

  assign check_fetch_start = mem_req_o.req && !mem_req_o.we && mem_req_o.addr == MAILBOX_BASE &&
      !check_waiting_q;
  assign check_doorbell_left = check_rises_q - check_fetches_q - 4'(check_fetch_start) -
      check_overruns_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_rises_q    <= '0;
      check_fetches_q  <= '0;
      check_overruns_q <= '0;
      check_doorbell_q <= 1'b0;
    end else begin
      check_rises_q    <= check_rises_q + 4'(doorbell_i && !check_doorbell_q);
      check_fetches_q  <= check_fetches_q + 4'(check_fetch_start);
      check_overruns_q <= check_overruns_q + 4'(doorbell_overrun);
      check_doorbell_q <= doorbell_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_doorbell_left == 4'(doorbell_held_q))
  else $error("cedar_cmd_ctrl: doorbell edge neither started, held nor counted as an overrun");

endmodule
