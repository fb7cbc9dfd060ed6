// cedar_tmr_scrubber: walks the store one word per interval. In the step cycle the store
// rewrites the word's majority into its copies; in the cycle after, the scrubber counts the
// disagreeing copies, keeps the last correction and folds the voted word into the pass CRC.
// All of its state is triplicated (cedar_tmr_state).
module cedar_tmr_scrubber #(
    parameter  cedar_tmr_pkg::tmr_cfg_t CFG        = cedar_tmr_pkg::TMR_CFG_DEFAULT,
    localparam int unsigned             WORDS      = int'(CFG.words),
    localparam int unsigned             ADDR_W     = cedar_tmr_pkg::WORD_ADDR_W,
    localparam int unsigned             WORD_W     = cedar_tmr_pkg::WORD_W,
    localparam int unsigned             COPIES     = cedar_tmr_pkg::COPIES,
    localparam int unsigned             INTERVAL_W = cedar_tmr_pkg::INTERVAL_W
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Voted SCRUB_INTERVAL, and its write (restart of the walk at word 0).
    input  logic                   [INTERVAL_W-1:0] interval_i,
    input  logic                                    restart_i,
    // A register write of a store word in this cycle (marks the pass dirty).
    input  logic                                    store_write_i,
    // Step: the store's view of the scrubbed word.
    output logic                                    scrub_en_o,
    output logic                   [    ADDR_W-1:0] scrub_addr_o,
    input  logic                   [    WORD_W-1:0] scrub_word_i,
    input  logic                   [    COPIES-1:0] scrub_disagree_i,
    input  logic                                    scrub_blocked_i,
    // Status, voted.
    output cedar_tmr_pkg::status_t                  status_o,
    output logic                                    correction_o
);

  import cedar_tmr_pkg::*;

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(WORDS - 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  walk_t walk_q;
  walk_t walk_d;
  stage_t stage_q;
  stage_t stage_d;
  pass_t pass_q;
  pass_t pass_d;
  status_t status_q;
  status_t status_d;

  // ---------------------------------------------------------------------------------------
  // Walk: interval timer and next word
  // ---------------------------------------------------------------------------------------
  logic step;

  assign step = (interval_i != '0) && (walk_q.timer == '0);

  always_comb begin
    walk_d = walk_q;
    if (restart_i) begin
      walk_d.timer = '0;
      walk_d.addr  = '0;
    end else if (step) begin
      walk_d.timer = interval_i - INTERVAL_W'(1);
      walk_d.addr  = (walk_q.addr == LAST_ADDR) ? '0 : walk_q.addr + ADDR_W'(1);
    end else if (walk_q.timer != '0) begin
      walk_d.timer = walk_q.timer - INTERVAL_W'(1);
    end
  end

  assign scrub_en_o   = step;
  assign scrub_addr_o = walk_q.addr;

  // ---------------------------------------------------------------------------------------
  // Stage: the step of this cycle, seen by the counters and the CRC in the next
  // ---------------------------------------------------------------------------------------
  always_comb begin
    stage_d.valid    = step;
    stage_d.addr     = walk_q.addr;
    // A blocked step rewrote nothing, so it counts nothing.
    stage_d.disagree = (step && !scrub_blocked_i) ? scrub_disagree_i : '0;
    stage_d.word     = scrub_word_i;
  end

  // ---------------------------------------------------------------------------------------
  // Pass: running CRC (from the stage) and dirty flag (from the step cycle)
  // ---------------------------------------------------------------------------------------
  logic [31:0] crc_in;
  logic [31:0] crc_next;
  logic        pass_first;
  logic        pass_last;

  assign pass_first = (stage_q.addr == '0);
  assign pass_last  = (stage_q.addr == LAST_ADDR);
  assign crc_in     = pass_first ? cedar_pkg::CRC_INIT : pass_q.crc;

  cedar_tmr_crc32 u_crc32 (
      .crc_i (crc_in),
      .word_i(stage_q.word),
      .crc_o (crc_next)
  );

  always_comb begin
    pass_d = pass_q;
    if (stage_q.valid) begin
      pass_d.crc = crc_next;
    end
    // The pass spans the cycles from its step at word 0 to its last step.
    if (step && walk_q.addr == '0) begin
      pass_d.dirty = store_write_i;
    end else begin
      pass_d.dirty = pass_q.dirty || store_write_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Status: corrections, last correction, pass CRC and count
  // ---------------------------------------------------------------------------------------
  logic corrected;

  assign corrected = stage_q.valid && (stage_q.disagree != '0);

  always_comb begin
    status_d = status_q;
    for (int copy = 0; copy < COPIES; copy++) begin
      if (stage_q.valid && stage_q.disagree[copy] && status_q.corrections[copy] != COUNT_MAX) begin
        status_d.corrections[copy] = status_q.corrections[copy] + 32'd1;
      end
    end
    if (corrected) begin
      status_d.last_corr = '{valid: 1'b1, copies: stage_q.disagree, addr: stage_q.addr};
    end
    if (stage_q.valid && pass_last) begin
      status_d.pass_crc   = crc_next ^ cedar_pkg::CRC_XOR_OUT;
      status_d.pass_dirty = pass_q.dirty;
      if (status_q.pass_count != COUNT_MAX) begin
        status_d.pass_count = status_q.pass_count + 32'd1;
      end
    end
  end

  assign status_o     = status_q;
  assign correction_o = corrected;

  // ---------------------------------------------------------------------------------------
  // Triplicated registers
  // ---------------------------------------------------------------------------------------
  cedar_tmr_state #(
      .WIDTH      ($bits(walk_t)),
      .RESET_VALUE('0)
  ) u_walk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (walk_d),
      .q_o   (walk_q)
  );

  cedar_tmr_state #(
      .WIDTH      ($bits(stage_t)),
      .RESET_VALUE('0)
  ) u_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (stage_d),
      .q_o   (stage_q)
  );

  cedar_tmr_state #(
      .WIDTH      ($bits(pass_t)),
      .RESET_VALUE('0)
  ) u_pass (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pass_d),
      .q_o   (pass_q)
  );

  cedar_tmr_state #(
      .WIDTH      ($bits(status_t)),
      .RESET_VALUE('0)
  ) u_status (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (status_d),
      .q_o   (status_q)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // The walk stays inside the store and steps every interval_i cycles.
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(walk_q.addr) < WORDS)
  else $error("cedar_tmr_scrubber: scrub address outside the store");
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_q.timer < interval_i || walk_q.timer == '0)
  else $error("cedar_tmr_scrubber: timer beyond the interval");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step && !restart_i && interval_i > INTERVAL_W'(1) |=> !step)
  else $error("cedar_tmr_scrubber: two steps closer than the interval");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step && !restart_i && interval_i == INTERVAL_W'(1) |=> step)
  else $error("cedar_tmr_scrubber: interval 1 missed a cycle");

  // A correction is counted once per disagreeing copy, and nothing else counts.
  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_count_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_q.valid && stage_q.disagree[copy] && status_q.corrections[copy] != COUNT_MAX |=>
        status_q.corrections[copy] == $past(
        status_q.corrections[copy]
    ) + 32'd1)
    else $error("cedar_tmr_scrubber: correction of copy %0d not counted once", copy);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(stage_q.valid && stage_q.disagree[copy]) |=> $stable(
        status_q.corrections[copy]
    ))
    else $error("cedar_tmr_scrubber: copy %0d counted without a correction", copy);
  end

  // A blocked step counts nothing; the disagreement seen is only ever that of one step.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step && scrub_blocked_i |=> stage_q.valid && stage_q.disagree == '0)
  else $error("cedar_tmr_scrubber: blocked step counted");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stage_q.valid |-> stage_q.disagree == '0)
  else $error("cedar_tmr_scrubber: disagreement without a step");

  // A pass completes exactly at the stage of its last word.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stage_q.valid && pass_last) |=> $stable(
      status_q.pass_count
  ) && $stable(
      status_q.pass_crc
  ))
  else $error("cedar_tmr_scrubber: pass completed away from its last word");

endmodule
