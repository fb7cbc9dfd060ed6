// cedar_tmr_copies: the three copies of the store in flip-flops, one voter per word, the
// registered voted image, the read and scrub multiplexers and the write priority of a word:
// register write, then fault injection, then scrub write-back.
module cedar_tmr_copies #(
    parameter  cedar_tmr_pkg::tmr_cfg_t CFG    = cedar_tmr_pkg::TMR_CFG_DEFAULT,
    localparam int unsigned             WORDS  = int'(CFG.words),
    localparam int unsigned             ADDR_W = cedar_tmr_pkg::WORD_ADDR_W,
    localparam int unsigned             WORD_W = cedar_tmr_pkg::WORD_W,
    localparam int unsigned             COPIES = cedar_tmr_pkg::COPIES
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Register write of one word: all three copies.
    input  logic                          wr_en_i,
    input  logic [ADDR_W-1:0]             wr_addr_i,
    input  logic [WORD_W-1:0]             wr_data_i,
    // Fault injection: one copy of one word takes its value XOR the mask.
    input  logic                          inj_en_i,
    input  logic [       1:0]             inj_copy_i,
    input  logic [ADDR_W-1:0]             inj_addr_i,
    input  logic [WORD_W-1:0]             inj_mask_i,
    // Register read: the voted word, combinational.
    input  logic [ADDR_W-1:0]             rd_addr_i,
    output logic [WORD_W-1:0]             rd_data_o,
    // Scrub step: the voted word and the copies that disagree with it, combinational; the
    // write-back of the majority at the edge ending the step unless blocked.
    input  logic                          scrub_en_i,
    input  logic [ADDR_W-1:0]             scrub_addr_i,
    output logic [WORD_W-1:0]             scrub_word_o,
    output logic [COPIES-1:0]             scrub_disagree_o,
    output logic                          scrub_blocked_o,
    output logic [ WORDS-1:0][WORD_W-1:0] image_o
);

  logic [WORD_W-1:0] copy_q[COPIES][WORDS];
  logic [WORDS-1:0][WORD_W-1:0] image_q;
  logic [WORDS-1:0][WORD_W-1:0] voted;

  // ---------------------------------------------------------------------------------------
  // Per-word voters and decoders
  // ---------------------------------------------------------------------------------------
  logic [WORDS-1:0] wr_hit;
  logic [WORDS-1:0] inj_hit;
  logic [WORDS-1:0] scrub_sel;
  logic [WORDS-1:0] scrub_fix;
  logic [WORDS-1:0] rd_sel;

  for (genvar word = 0; word < WORDS; word++) begin : gen_word
    logic [WORD_W-1:0] word_copies[COPIES];
    for (genvar copy = 0; copy < COPIES; copy++) begin : gen_copy_tap
      assign word_copies[copy] = copy_q[copy][word];
    end

    cedar_tmr_vote #(
        .WIDTH(WORD_W)
    ) u_vote (
        .copy_i(word_copies),
        .vote_o(voted[word])
    );

    assign wr_hit[word]    = wr_en_i && (wr_addr_i == ADDR_W'(word));
    assign inj_hit[word]   = inj_en_i && (inj_addr_i == ADDR_W'(word));
    assign scrub_sel[word] = (scrub_addr_i == ADDR_W'(word));
    assign rd_sel[word]    = (rd_addr_i == ADDR_W'(word));
    // A register write or an injection to the word being scrubbed wins over the write-back.
    assign scrub_fix[word] = scrub_en_i && scrub_sel[word] && !wr_hit[word] && !inj_hit[word];
  end

  // ---------------------------------------------------------------------------------------
  // The copies
  // ---------------------------------------------------------------------------------------
  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_copy
    // Each copy holds its own value between writes; keep stops synthesis from merging copies
    // that it might prove equal.
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int word = 0; word < WORDS; word++) begin
          copy_q[copy][word] <= CFG.reset_image[word];
        end
      end else begin
        for (int word = 0; word < WORDS; word++) begin
          if (wr_hit[word]) begin
            copy_q[copy][word] <= wr_data_i;
          end else if (inj_hit[word] && (inj_copy_i == 2'(copy))) begin
            copy_q[copy][word] <= copy_q[copy][word] ^ inj_mask_i;
          end else if (scrub_fix[word]) begin
            copy_q[copy][word] <= voted[word];
          end
        end
      end
    end
  end

  // The output register is reloaded from the vote every cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int word = 0; word < WORDS; word++) begin
        image_q[word] <= CFG.reset_image[word];
      end
    end else begin
      image_q <= voted;
    end
  end

  assign image_o = image_q;

  // ---------------------------------------------------------------------------------------
  // Read and scrub multiplexers (one-hot AND-OR; an address at or above WORDS selects 0)
  // ---------------------------------------------------------------------------------------
  logic [WORD_W-1:0] scrub_copies[COPIES];

  always_comb begin
    rd_data_o = '0;
    for (int word = 0; word < WORDS; word++) begin
      rd_data_o |= {WORD_W{rd_sel[word]}} & voted[word];
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_scrub_mux
    always_comb begin
      scrub_copies[copy] = '0;
      for (int word = 0; word < WORDS; word++) begin
        scrub_copies[copy] |= {WORD_W{scrub_sel[word]}} & copy_q[copy][word];
      end
    end
    assign scrub_disagree_o[copy] = |(scrub_copies[copy] ^ scrub_word_o);
  end

  cedar_tmr_vote #(
      .WIDTH(WORD_W)
  ) u_scrub_vote (
      .copy_i(scrub_copies),
      .vote_o(scrub_word_o)
  );

  assign scrub_blocked_o = |(scrub_sel & (wr_hit | inj_hit));

  // ---------------------------------------------------------------------------------------
  // Assertions (on voted values: they hold while at most one copy of a bit is upset)
  // ---------------------------------------------------------------------------------------
  // The vote of one word, by address; an address at or above WORDS gives 0.
  function automatic logic [WORD_W-1:0] vote_at(input logic [ADDR_W-1:0] addr);
    logic [WORD_W-1:0] value;
    value = '0;
    for (int word = 0; word < WORDS; word++) begin
      if (addr == ADDR_W'(word)) begin
        value = voted[word];
      end
    end
    return value;
  endfunction

  logic chk_scrub_in_range;
  assign chk_scrub_in_range = 32'(scrub_addr_i) < WORDS;

  // The multiplexers select the word's own vote.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_data_o == vote_at(rd_addr_i))
  else $error("cedar_tmr_copies: read data is not the vote of the addressed word");
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_word_o == vote_at(scrub_addr_i))
  else $error("cedar_tmr_copies: scrub word is not the vote of the scrubbed word");

  // Every write, injection and step addresses a word of the store.
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> 32'(wr_addr_i) < WORDS)
  else $error("cedar_tmr_copies: register write outside the store");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inj_en_i |-> 32'(inj_addr_i) < WORDS && 32'(inj_copy_i) < COPIES)
  else $error("cedar_tmr_copies: injection outside the store");
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_en_i |-> chk_scrub_in_range)
  else $error("cedar_tmr_copies: scrub step outside the store");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_en_i && inj_en_i))
  else $error("cedar_tmr_copies: register write and injection in one cycle");

  // A register write takes effect in all copies, also when the scrubber is on that word.
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |=> vote_at(
      $past(wr_addr_i)
  ) == $past(
      wr_data_i
  ))
  else $error("cedar_tmr_copies: register write lost");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_en_i && wr_en_i && wr_addr_i == scrub_addr_i |-> scrub_blocked_o && !(|scrub_fix))
  else $error("cedar_tmr_copies: scrub write-back not blocked by a register write");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_en_i && inj_en_i && inj_addr_i == scrub_addr_i |-> scrub_blocked_o && !(|scrub_fix))
  else $error("cedar_tmr_copies: scrub write-back not blocked by an injection");

  // A scrub write-back rewrites the majority: the vote of the word does not change.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_en_i && !scrub_blocked_o |=> vote_at(
      $past(scrub_addr_i)
  ) == $past(
      scrub_word_o
  ))
  else $error("cedar_tmr_copies: scrub write-back changed the voted word");

  // image_o is the vote of the cycle before. image_q is not triplicated: an upset of one of
  // its flops shows for one cycle, so one bit may differ, and never the same bit in two
  // cycles running (a register that failed to reload would).
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> $countones(
      image_o ^ $past(voted)
  ) <= 1)
  else $error("cedar_tmr_copies: image_o is not the registered vote");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni, 2
  ) |-> ((image_o ^ $past(
      voted
  )) & ($past(
      image_o
  ) ^ $past(
      voted, 2
  ))) == '0)
  else $error("cedar_tmr_copies: image_o held a value the vote does not have");

endmodule
