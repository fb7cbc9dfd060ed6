// cedar_wave_fifo: word FIFO between the readout and the block writer's word stream, on
// cedar_ram_1r1w with a three-entry prefetch buffer so that the writer can take a word every
// cycle, and a four-entry FIFO of record side information (length, timestamp, drops) that is
// popped with each record's first word. free_o (registered) lets the readout start a record
// only when all of it fits.
module cedar_wave_fifo #(
    parameter  cedar_wave_pkg::wave_cfg_t CFG   = cedar_wave_pkg::WAVE_CFG_DEFAULT,
    localparam int unsigned               DEPTH = int'(CFG.fifo_words)
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    // Readout side.
    input  logic                                                             push_valid_i,
    input  logic                      [                                31:0] push_word_i,
    input  logic                                                             push_first_i,
    input  logic                                                             info_push_i,
    input  cedar_wave_pkg::rec_info_t                                        info_i,
    output logic                      [$clog2(int'(CFG.fifo_words) + 1)-1:0] free_o,
    output logic                                                             empty_o,
    output logic                                                             info_room_o,
    // Block writer word stream.
    output logic                                                             rec_valid_o,
    output logic                      [                                31:0] rec_word_o,
    output logic                                                             rec_first_o,
    output logic                      [            cedar_pkg::REC_LEN_W-1:0] rec_len_o,
    output cedar_pkg::timestamp_t                                            rec_ts_o,
    output logic                      [    cedar_wave_pkg::DROP_COUNT_W-1:0] rec_drops_o,
    input  logic                                                             rec_ready_i
);

  localparam int unsigned WIDTH = 33;  // word and first-word mark
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  // As in the staging FIFO: the RAM read is issued from registered occupancy alone and still
  // sustains one pop per cycle.
  localparam int unsigned PREFETCH = 3;
  localparam int unsigned PF_CNT_W = 2;
  localparam int unsigned INFO_DEPTH = 4;
  localparam int unsigned INFO_PTR_W = 2;

  // The longest record must fit whole, with room for a block change of the writer behind it.
  if (!(DEPTH == 256 || DEPTH == 512)) begin : gen_depth_check
    $error("cedar_wave_fifo: fifo_words must be 256 or 512");
  end

  // ---------------------------------------------------------------------------------------
  // Word FIFO
  // ---------------------------------------------------------------------------------------
  logic [ LEVEL_W-1:0] total_q;
  logic [ LEVEL_W-1:0] free_q;
  logic                empty_q;
  logic [    ADDR_W:0] ram_count_q;
  logic [  ADDR_W-1:0] ram_wr_ptr_q;
  logic [  ADDR_W-1:0] ram_rd_ptr_q;
  logic                inflight_q;
  logic [PF_CNT_W-1:0] pf_count_q;
  logic [   WIDTH-1:0] pf_data_q    [PREFETCH];

  logic [   WIDTH-1:0] wr_data;
  logic                pop;
  logic                pf_room;
  logic                ram_rd_en;
  logic                bypass;
  logic                ram_wr_en;
  logic [   WIDTH-1:0] ram_rd_data;

  assign wr_data   = {push_first_i, push_word_i};
  assign pop       = rec_ready_i && (pf_count_q != '0);
  assign pf_room   = (32'(pf_count_q) + 32'(inflight_q)) < PREFETCH;
  // Every RAM entry counted in ram_count_q was written in an earlier cycle.
  assign ram_rd_en = (ram_count_q != '0) && pf_room;
  // A push bypasses the RAM when every older word is already prefetched or in flight.
  assign bypass    = push_valid_i && (ram_count_q == '0) && pf_room;
  assign ram_wr_en = push_valid_i && !bypass;

  cedar_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_ptr_q),
      .wr_data_i(wr_data),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_ptr_q),
      .rd_data_o(ram_rd_data)
  );

  // Prefetch buffer: the next state is prepared for both outcomes of the pop, which comes
  // late in the cycle (from the memory grant through the block writer) and only selects.
  logic [PF_CNT_W-1:0] ram_slot_keep;
  logic [PF_CNT_W-1:0] ram_slot_shift;
  logic [PF_CNT_W-1:0] bypass_slot_keep;
  logic [PF_CNT_W-1:0] bypass_slot_shift;
  logic [PF_CNT_W-1:0] pf_count_d;
  logic [   WIDTH-1:0] pf_data_keep      [PREFETCH];
  logic [   WIDTH-1:0] pf_data_shift     [PREFETCH];
  logic [   WIDTH-1:0] pf_data_d         [PREFETCH];

  assign ram_slot_keep = pf_count_q;
  assign ram_slot_shift = pf_count_q - PF_CNT_W'(1);
  assign bypass_slot_keep = ram_slot_keep + PF_CNT_W'(inflight_q);
  assign bypass_slot_shift = ram_slot_shift + PF_CNT_W'(inflight_q);
  assign pf_count_d        = pop ? bypass_slot_shift + PF_CNT_W'(bypass) :
      bypass_slot_keep + PF_CNT_W'(bypass);

  always_comb begin
    for (int entry = 0; entry < PREFETCH; entry++) begin
      if (inflight_q && ram_slot_keep == PF_CNT_W'(entry)) begin
        pf_data_keep[entry] = ram_rd_data;
      end else if (bypass && bypass_slot_keep == PF_CNT_W'(entry)) begin
        pf_data_keep[entry] = wr_data;
      end else begin
        pf_data_keep[entry] = pf_data_q[entry];
      end
      if (inflight_q && ram_slot_shift == PF_CNT_W'(entry)) begin
        pf_data_shift[entry] = ram_rd_data;
      end else if (bypass && bypass_slot_shift == PF_CNT_W'(entry)) begin
        pf_data_shift[entry] = wr_data;
      end else if (entry < PREFETCH - 1) begin
        pf_data_shift[entry] = pf_data_q[entry+1];
      end else begin
        pf_data_shift[entry] = pf_data_q[entry];
      end
      pf_data_d[entry] = pop ? pf_data_shift[entry] : pf_data_keep[entry];
    end
  end

  // Occupancy: both outcomes of the pop from registers, the pop selects.
  logic [LEVEL_W-1:0] total_keep;
  logic [LEVEL_W-1:0] total_shift;
  logic [LEVEL_W-1:0] free_keep;
  logic [LEVEL_W-1:0] free_shift;

  assign total_keep  = push_valid_i ? total_q + LEVEL_W'(1) : total_q;
  assign total_shift = push_valid_i ? total_q : total_q - LEVEL_W'(1);
  assign free_keep   = push_valid_i ? free_q - LEVEL_W'(1) : free_q;
  assign free_shift  = push_valid_i ? free_q : free_q + LEVEL_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q      <= '0;
      free_q       <= LEVEL_W'(DEPTH);
      empty_q      <= 1'b1;
      ram_count_q  <= '0;
      ram_wr_ptr_q <= '0;
      ram_rd_ptr_q <= '0;
      inflight_q   <= 1'b0;
      pf_count_q   <= '0;
    end else begin
      total_q    <= pop ? total_shift : total_keep;
      free_q     <= pop ? free_shift : free_keep;
      empty_q    <= pop ? (total_shift == '0) : (total_keep == '0);
      inflight_q <= ram_rd_en;
      pf_count_q <= pf_count_d;
      if (ram_wr_en) begin
        ram_wr_ptr_q <= ram_wr_ptr_q + ADDR_W'(1);
      end
      if (ram_rd_en) begin
        ram_rd_ptr_q <= ram_rd_ptr_q + ADDR_W'(1);
      end
      if (ram_wr_en && !ram_rd_en) begin
        ram_count_q <= ram_count_q + (ADDR_W + 1)'(1);
      end else if (!ram_wr_en && ram_rd_en) begin
        ram_count_q <= ram_count_q - (ADDR_W + 1)'(1);
      end
    end
  end

  // Word data carry no control; reset anyway so that the head is never unknown.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < PREFETCH; entry++) begin
        pf_data_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < PREFETCH; entry++) begin
        pf_data_q[entry] <= pf_data_d[entry];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Record side information
  // ---------------------------------------------------------------------------------------
  cedar_wave_pkg::rec_info_t                  info_q        [INFO_DEPTH];
  logic                      [INFO_PTR_W-1:0] info_wr_ptr_q;
  logic                      [INFO_PTR_W-1:0] info_rd_ptr_q;
  logic                      [  INFO_PTR_W:0] info_count_q;
  logic                                       info_pop;

  assign info_pop = pop && pf_data_q[0][WIDTH-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < INFO_DEPTH; entry++) begin
        info_q[entry] <= '0;
      end
      info_wr_ptr_q <= '0;
      info_rd_ptr_q <= '0;
      info_count_q  <= '0;
    end else begin
      if (info_push_i) begin
        info_q[info_wr_ptr_q] <= info_i;
        info_wr_ptr_q         <= info_wr_ptr_q + INFO_PTR_W'(1);
      end
      if (info_pop) begin
        info_rd_ptr_q <= info_rd_ptr_q + INFO_PTR_W'(1);
      end
      if (info_push_i && !info_pop) begin
        info_count_q <= info_count_q + (INFO_PTR_W + 1)'(1);
      end else if (!info_push_i && info_pop) begin
        info_count_q <= info_count_q - (INFO_PTR_W + 1)'(1);
      end
    end
  end

  assign free_o      = free_q;
  assign empty_o     = empty_q;
  assign info_room_o = (32'(info_count_q) < INFO_DEPTH);
  assign rec_valid_o = (pf_count_q != '0);
  assign rec_word_o  = pf_data_q[0][31:0];
  assign rec_first_o = pf_data_q[0][WIDTH-1];
  assign rec_len_o   = info_q[info_rd_ptr_q].len;
  assign rec_ts_o    = info_q[info_rd_ptr_q].ts;
  assign rec_drops_o = info_q[info_rd_ptr_q].drops;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_valid_i && 32'(total_q) == DEPTH))
  else $error("cedar_wave_fifo: push while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(info_push_i && !info_room_o))
  else $error("cedar_wave_fifo: record information pushed while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_valid_i, rec_ready_i}))
  else $error("cedar_wave_fifo: unknown push or ready");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_o == !empty_q)
  else $error("cedar_wave_fifo: head valid disagrees with occupancy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(total_q) == 32'(ram_count_q) + 32'(inflight_q) + 32'(pf_count_q))
  else $error("cedar_wave_fifo: occupancy counters disagree");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_q) + 32'(total_q) == DEPTH)
  else $error("cedar_wave_fifo: free count disagrees with occupancy");
  // A record's first word is never at the head without its side information.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o && rec_first_o |-> info_count_q != '0)
  else $error("cedar_wave_fifo: first word without record information");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(ram_wr_en && ram_rd_en && ram_wr_ptr_q == ram_rd_ptr_q))
  else $error("cedar_wave_fifo: RAM read and write of the same word");
  // Held stable until taken, as the word stream requires.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      {rec_word_o, rec_first_o}
  ))
  else $error("cedar_wave_fifo: offered word changed before it was taken");

endmodule
