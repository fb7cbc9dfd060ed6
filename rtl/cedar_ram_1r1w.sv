// cedar_ram_1r1w: one-read one-write RAM, synchronous write, synchronous read of one cycle
// latency. Arrays of up to FLOP_LIMIT_BITS bits are flops; larger ones are banked
// fakeregfile_128x64 macros. A read of the word written in the same cycle returns the old
// contents (read-first). rd_data_o is undefined after a cycle without a read. Contents are
// not reset and not promised across a reset.
module cedar_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // The layout flow refuses inferred memories above this size.
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  // Geometry of the ASAP7 fakeregfile_128x64 macro.
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : gen_flops

    // Contents are data, not control: not reset.
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // Non-blocking assignment samples mem_q before this edge's write: read-first.
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : gen_macros

    localparam int unsigned BANKS = DEPTH / MACRO_DEPTH;

    if (DEPTH % MACRO_DEPTH != 0) begin : gen_depth_check
      $error("cedar_ram_1r1w: a macro RAM needs DEPTH a multiple of 128");
    end
    if (WIDTH > MACRO_WIDTH) begin : gen_width_check
      $error("cedar_ram_1r1w: a macro RAM needs WIDTH of at most 64");
    end

    logic [      BANKS-1:0] bank_wr_en;
    logic [      BANKS-1:0] bank_rd_en;
    logic [MACRO_WIDTH-1:0] bank_wr_data;
    // verilator lint_off UNUSEDSIGNAL  // macro data bits above WIDTH are padding
    logic [MACRO_WIDTH-1:0] bank_rd_data [BANKS];
    // verilator lint_on UNUSEDSIGNAL

    // Data narrower than the macro is padded with zeros.
    always_comb begin
      bank_wr_data = '0;
      bank_wr_data[WIDTH-1:0] = wr_data_i;
    end

    if (BANKS == 1) begin : gen_one_bank

      assign bank_wr_en = wr_en_i;
      assign bank_rd_en = rd_en_i;
      assign rd_data_o  = bank_rd_data[0][WIDTH-1:0];

    end else begin : gen_bank_select

      localparam int unsigned BANK_W = ADDR_W - MACRO_ADDR_W;

      logic [BANK_W-1:0] wr_bank;
      logic [BANK_W-1:0] rd_bank;
      logic [BANK_W-1:0] rd_bank_q;

      assign wr_bank = wr_addr_i[ADDR_W-1:MACRO_ADDR_W];
      assign rd_bank = rd_addr_i[ADDR_W-1:MACRO_ADDR_W];

      for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank_enable
        assign bank_wr_en[bank] = wr_en_i && (wr_bank == BANK_W'(bank));
        assign bank_rd_en[bank] = rd_en_i && (rd_bank == BANK_W'(bank));
      end

      // The macro registers its read data on rclk; registering the bank index alongside
      // puts the output mux after the macro, in the cycle that uses the data.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_bank_q <= '0;
        end else if (rd_en_i) begin
          rd_bank_q <= rd_bank;
        end
      end

      assign rd_data_o = bank_rd_data[rd_bank_q][WIDTH-1:0];

    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (bank_rd_en[bank]),
          .raddr_in (rd_addr_i[MACRO_ADDR_W-1:0]),
          .rdata_out(bank_rd_data[bank]),
          .wen_in   (bank_wr_en[bank]),
          .waddr_in (wr_addr_i[MACRO_ADDR_W-1:0]),
          .wdata_in (bank_wr_data),
          .wmask_in ({MACRO_WIDTH{1'b1}})
      );
    end

  end

  // Enables and addresses are known whenever they are used.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({wr_en_i, rd_en_i}))
  else $error("cedar_ram_1r1w: unknown enable");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> !$isunknown(wr_addr_i))
  else $error("cedar_ram_1r1w: unknown write address");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> !$isunknown(rd_addr_i))
  else $error("cedar_ram_1r1w: unknown read address");

  // Addresses stay below DEPTH, which matters when DEPTH is not a power of two.
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> 32'(wr_addr_i) < DEPTH)
  else $error("cedar_ram_1r1w: write address beyond DEPTH");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> 32'(rd_addr_i) < DEPTH)
  else $error("cedar_ram_1r1w: read address beyond DEPTH");

endmodule
