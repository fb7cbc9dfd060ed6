// cedar_staging_fifo: the record staging buffer, a 64-bit FIFO of CFG.staging_depth records on
// cedar_ram_1r1w with a three-entry prefetch buffer in front of the read side. A record
// written into a FIFO whose older records are all prefetched goes straight into the buffer,
// so rd_valid_o rises the cycle after the write and is high exactly while the FIFO is not
// empty; a consumer can pop every cycle.
module cedar_staging_fifo #(
    parameter cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT,
    localparam int unsigned DEPTH = int'(CFG.staging_depth),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Write side.
    input  logic                           wr_valid_i,
    input  logic [cedar_pkg::RECORD_W-1:0] wr_data_i,
    output logic                           full_o,
    output logic                           empty_o,
    output logic [            LEVEL_W-1:0] level_o,
    // Read side: rd_data_o is the head while rd_valid_o; rd_pop_i takes it.
    output logic                           rd_valid_o,
    output logic [cedar_pkg::RECORD_W-1:0] rd_data_o,
    input  logic                           rd_pop_i
);

  localparam int unsigned WIDTH = cedar_pkg::RECORD_W;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  // Three prefetch entries let the RAM read be issued from registered occupancy alone (no
  // path from rd_pop_i to the RAM read enable) and still sustain one pop per cycle: one
  // entry is popped, one read is in flight, one more can be requested.
  localparam int unsigned PREFETCH = 3;
  localparam int unsigned PF_CNT_W = 2;

  if (!(DEPTH == 128 || DEPTH == 256 || DEPTH == 512 || DEPTH == 1024)) begin : gen_depth_check
    $error("cedar_staging_fifo: staging_depth must be 128, 256, 512 or 1024");
  end

  // Occupancy: total records held, records in the RAM not yet read, one read in flight,
  // and the prefetch entries (valid entries are packed from index 0, the head).
  logic [ LEVEL_W-1:0] total_q;
  logic                full_q;
  logic                empty_q;
  logic [    ADDR_W:0] ram_count_q;
  logic [  ADDR_W-1:0] ram_wr_ptr_q;
  logic [  ADDR_W-1:0] ram_rd_ptr_q;
  logic                inflight_q;
  logic [PF_CNT_W-1:0] pf_count_q;
  logic [   WIDTH-1:0] pf_data_q    [PREFETCH];

  logic                wr_take;
  logic                pop_take;
  logic                pf_room;
  logic                ram_rd_en;
  logic                bypass;
  logic                ram_wr_en;
  logic [   WIDTH-1:0] ram_rd_data;

  // Writes while full and pops while empty are ignored (and flagged by the assertions).
  assign wr_take   = wr_valid_i && !full_q;
  assign pop_take  = rd_pop_i && (pf_count_q != '0);

  // Room for one more entry in the prefetch buffer even if nothing is popped this cycle.
  assign pf_room   = (32'(pf_count_q) + 32'(inflight_q)) < PREFETCH;
  // Every RAM entry counted in ram_count_q was written in an earlier cycle, so the read
  // never addresses the word being written in the same cycle.
  assign ram_rd_en = (ram_count_q != '0) && pf_room;
  // A write bypasses the RAM when every older record is already prefetched or in flight.
  assign bypass    = wr_take && (ram_count_q == '0) && pf_room;
  assign ram_wr_en = wr_take && !bypass;

  cedar_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_ptr_q),
      .wr_data_i(wr_data_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_ptr_q),
      .rd_data_o(ram_rd_data)
  );

  // Prefetch buffer: shift out the popped head, then append the RAM data that arrives this
  // cycle and then a bypassed write, in that order (the RAM entry is the older one). The
  // next state is prepared for both outcomes of the pop, which comes late in the cycle (from
  // the memory grant through the block writer) and only selects between them.
  logic [PF_CNT_W-1:0] pf_count_d;
  logic [   WIDTH-1:0] pf_data_d         [PREFETCH];
  logic [   WIDTH-1:0] pf_data_keep      [PREFETCH];
  logic [   WIDTH-1:0] pf_data_shift     [PREFETCH];
  logic [PF_CNT_W-1:0] pf_count_keep;
  logic [PF_CNT_W-1:0] pf_count_shift;

  logic [PF_CNT_W-1:0] ram_slot_keep;
  logic [PF_CNT_W-1:0] ram_slot_shift;
  logic [PF_CNT_W-1:0] bypass_slot_keep;
  logic [PF_CNT_W-1:0] bypass_slot_shift;

  assign ram_slot_keep     = pf_count_q;
  assign ram_slot_shift    = pf_count_q - PF_CNT_W'(1);
  assign bypass_slot_keep  = ram_slot_keep + PF_CNT_W'(inflight_q);
  assign bypass_slot_shift = ram_slot_shift + PF_CNT_W'(inflight_q);
  assign pf_count_keep     = bypass_slot_keep + PF_CNT_W'(bypass);
  assign pf_count_shift    = bypass_slot_shift + PF_CNT_W'(bypass);

  always_comb begin
    for (int entry = 0; entry < PREFETCH; entry++) begin
      if (inflight_q && ram_slot_keep == PF_CNT_W'(entry)) begin
        pf_data_keep[entry] = ram_rd_data;
      end else if (bypass && bypass_slot_keep == PF_CNT_W'(entry)) begin
        pf_data_keep[entry] = wr_data_i;
      end else begin
        pf_data_keep[entry] = pf_data_q[entry];
      end
      if (inflight_q && ram_slot_shift == PF_CNT_W'(entry)) begin
        pf_data_shift[entry] = ram_rd_data;
      end else if (bypass && bypass_slot_shift == PF_CNT_W'(entry)) begin
        pf_data_shift[entry] = wr_data_i;
      end else if (entry < PREFETCH - 1) begin
        pf_data_shift[entry] = pf_data_q[entry+1];
      end else begin
        pf_data_shift[entry] = pf_data_q[entry];
      end
      pf_data_d[entry] = pop_take ? pf_data_shift[entry] : pf_data_keep[entry];
    end
  end

  assign pf_count_d = pop_take ? pf_count_shift : pf_count_keep;

  // Occupancy likewise: both outcomes of the pop from registers, the pop selects. A write is
  // taken only when not full, and a pop leaves fewer than DEPTH records.
  logic [LEVEL_W-1:0] total_keep;
  logic [LEVEL_W-1:0] total_shift;
  logic               full_keep;
  logic               empty_shift;
  logic [LEVEL_W-1:0] total_d;
  logic               full_d;
  logic               empty_d;

  assign total_keep  = wr_take ? total_q + LEVEL_W'(1) : total_q;
  assign total_shift = wr_take ? total_q : total_q - LEVEL_W'(1);
  assign full_keep   = wr_take ? (total_q == LEVEL_W'(DEPTH - 1)) : full_q;
  assign empty_shift = !wr_take && (total_q == LEVEL_W'(1));
  assign total_d     = pop_take ? total_shift : total_keep;
  assign full_d      = !pop_take && full_keep;
  assign empty_d     = pop_take ? empty_shift : (empty_q && !wr_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q      <= '0;
      full_q       <= 1'b0;
      empty_q      <= 1'b1;
      ram_count_q  <= '0;
      ram_wr_ptr_q <= '0;
      ram_rd_ptr_q <= '0;
      inflight_q   <= 1'b0;
      pf_count_q   <= '0;
    end else begin
      total_q    <= total_d;
      full_q     <= full_d;
      empty_q    <= empty_d;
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

  // Record data carries no control; reset anyway so that the head is never unknown.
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

  assign full_o     = full_q;
  assign empty_o    = empty_q;
  assign level_o    = total_q;
  assign rd_valid_o = (pf_count_q != '0);
  assign rd_data_o  = pf_data_q[0];

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_valid_i && full_q))
  else $error("cedar_staging_fifo: write while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_pop_i && !rd_valid_o))
  else $error("cedar_staging_fifo: pop while empty");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      wr_valid_i
  ) && !$isunknown(
      rd_pop_i
  ))
  else $error("cedar_staging_fifo: unknown write or pop");
  // The head is valid exactly while the FIFO holds a record.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_o == !empty_q)
  else $error("cedar_staging_fifo: head valid disagrees with occupancy");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(total_q) == 32'(ram_count_q) + 32'(inflight_q) + 32'(pf_count_q))
  else $error("cedar_staging_fifo: occupancy counters disagree");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(total_q) <= DEPTH)
  else $error("cedar_staging_fifo: occupancy beyond capacity");
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_q == (32'(total_q) == DEPTH))
  else $error("cedar_staging_fifo: full flag disagrees with occupancy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_q == (total_q == '0))
  else $error("cedar_staging_fifo: empty flag disagrees with occupancy");
  // No read of the word being written in the same cycle (read-first is never relied on).
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(ram_wr_en && ram_rd_en && ram_wr_ptr_q == ram_rd_ptr_q))
  else $error("cedar_staging_fifo: RAM read and write of the same word");
  // The level follows the records taken and popped: a write while full and a pop while
  // empty change nothing.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> 32'(total_q) == $past(
      32'(total_q) + 32'(wr_take) - 32'(pop_take)
  ))
  else $error("cedar_staging_fifo: level does not follow the writes and pops taken");

endmodule
