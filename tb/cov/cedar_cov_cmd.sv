// cedar_cov_cmd: cover points of the command controller (test plan, cover points), bound into
// every cedar_cmd_ctrl: each opcode answered, each status, echo lengths, each refusal cause,
// doorbell overrun and a reset while a command executes.
module cedar_cov_cmd (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       header_accept_i,
    input cedar_pkg::cmd_word_t       cmd_i,
    input cedar_pkg::status_e         status_i,
    input logic                 [3:0] reply_len_i,
    input logic                       run_i,
    input logic                       streaming_i,
    input logic                       doorbell_overrun_i,
    input logic                       busy_i
);
  import cedar_pkg::*;

  logic answered_ok;
  logic busy_seen_q;

  function automatic logic answered(input status_e status);
    return header_accept_i && status_i == status;
  endfunction

  function automatic logic refused(input status_e status, input opcode_e opcode);
    return answered(status) && cmd_i.opcode == opcode;
  endfunction

  assign answered_ok = answered(ST_OK);

  // The busy flag of the cycle before each edge: high at an edge in reset means the reset
  // came while a command was in execution.
  initial busy_seen_q = 1'b0;
  always @(posedge clk_i) begin
    busy_seen_q <= rst_ni && busy_i;
  end

  cov_op_echo :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered_ok && cmd_i.opcode == OP_ECHO);
  cov_op_stream :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered_ok && cmd_i.opcode == OP_STREAM);
  cov_op_spi :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered_ok && cmd_i.opcode == OP_SPI);
  cov_op_coef :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered_ok && cmd_i.opcode == OP_COEF);
  cov_op_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered_ok && cmd_i.opcode == OP_RUN);
  cov_op_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered_ok && cmd_i.opcode == OP_STOP);
  cov_op_status :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered_ok && cmd_i.opcode == OP_STATUS);
  cov_op_chan_cfg :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      answered_ok && cmd_i.opcode == OP_CHAN_CFG);
  cov_op_reg :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered_ok && cmd_i.opcode == OP_REG);

  cov_st_err_opcode :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered(ST_ERR_OPCODE));
  cov_st_err_sync :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered(ST_ERR_SYNC));
  cov_st_err_length :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered(ST_ERR_LENGTH));
  cov_st_err_args :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered(ST_ERR_ARGS));
  cov_st_refused_device :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered(ST_REFUSED_DEVICE));
  cov_st_refused_channel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered(ST_REFUSED_CHANNEL));
  cov_st_refused_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered(ST_REFUSED_BUSY));
  cov_st_reg_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered(ST_REG_SLVERR));
  cov_st_reg_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answered(ST_REG_TIMEOUT));

  cov_echo_len_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      answered_ok && cmd_i.opcode == OP_ECHO && reply_len_i == 4'd0);
  cov_echo_len_15 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      answered_ok && cmd_i.opcode == OP_ECHO && reply_len_i == 4'd15);

  // Refusals, each cause: a preselection byte with no device, a channel beyond the
  // configuration (both bank opcodes), stream while running or streaming, run while streaming.
  cov_refused_spi_device :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused(ST_REFUSED_DEVICE, OP_SPI));
  cov_refused_coef_channel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused(ST_REFUSED_CHANNEL, OP_COEF));
  cov_refused_chan_cfg_channel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused(ST_REFUSED_CHANNEL, OP_CHAN_CFG));
  cov_refused_stream_running :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused(
      ST_REFUSED_BUSY, OP_STREAM
  ) && run_i);
  cov_refused_stream_streaming :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused(
      ST_REFUSED_BUSY, OP_STREAM
  ) && !run_i && streaming_i);
  cov_refused_run_streaming :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused(ST_REFUSED_BUSY, OP_RUN));

  cov_doorbell_overrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni) doorbell_overrun_i);
  cov_cmd_reset_busy :
  cover property (@(posedge clk_i) !rst_ni && busy_seen_q);
endmodule

bind cedar_cmd_ctrl cedar_cov_cmd u_cov_cmd (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .header_accept_i   (header_accept),
    .cmd_i             (cmd_q),
    .status_i          (status_q),
    .reply_len_i       (len_q),
    .run_i             (run_q),
    .streaming_i       (streaming_i),
    .doorbell_overrun_i(doorbell_overrun),
    .busy_i            (state_q != S_IDLE)
);
