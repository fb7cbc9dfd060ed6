// cedar_ram_1rw: one-port RAM, synchronous write, synchronous read of one cycle latency; a
// cycle either writes or reads. Arrays of up to FLOP_LIMIT_BITS bits are flops; larger ones
// are fakeram7_256x256 macros banked by depth. rd_data_o is undefined after a cycle without a
// read. Contents are not reset and not promised across a reset.
module cedar_ram_1rw #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // The layout flow refuses inferred memories above this size.
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  // Geometry of the ASAP7 fakeram7_256x256 macro.
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 256;
  localparam int unsigned MACRO_ADDR_W = 8;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : gen_flops

    // Contents are data, not control: not reset.
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rd_data_q <= mem_q[addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : gen_macros

    localparam int unsigned BANKS = DEPTH / MACRO_DEPTH;

    if (DEPTH % MACRO_DEPTH != 0) begin : gen_depth_check
      $error("cedar_ram_1rw: a macro RAM needs DEPTH a multiple of 256");
    end
    if (WIDTH > MACRO_WIDTH) begin : gen_width_check
      $error("cedar_ram_1rw: a macro RAM needs WIDTH of at most 256");
    end

    logic [      BANKS-1:0] bank_en;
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

      assign bank_en   = en_i;
      assign rd_data_o = bank_rd_data[0][WIDTH-1:0];

    end else begin : gen_bank_select

      localparam int unsigned BANK_W = ADDR_W - MACRO_ADDR_W;

      logic [BANK_W-1:0] bank;
      logic [BANK_W-1:0] rd_bank_q;

      assign bank = addr_i[ADDR_W-1:MACRO_ADDR_W];

      for (genvar index = 0; index < BANKS; index++) begin : gen_bank_enable
        assign bank_en[index] = en_i && (bank == BANK_W'(index));
      end

      // The macro registers its read data; registering the bank index alongside puts the
      // output mux after the macro, in the cycle that uses the data.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_bank_q <= '0;
        end else if (en_i && !we_i) begin
          rd_bank_q <= bank;
        end
      end

      assign rd_data_o = bank_rd_data[rd_bank_q][WIDTH-1:0];

    end

    for (genvar index = 0; index < BANKS; index++) begin : gen_bank
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (bank_en[index]),
          .we_in  (we_i),
          .addr_in(addr_i[MACRO_ADDR_W-1:0]),
          .wd_in  (bank_wr_data),
          .rd_out (bank_rd_data[index])
      );
    end

  end

  // Enables and addresses are known whenever they are used.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(en_i))
  else $error("cedar_ram_1rw: unknown enable");
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> !$isunknown({we_i, addr_i}))
  else $error("cedar_ram_1rw: unknown write enable or address");

  // Addresses stay below DEPTH, which matters when DEPTH is not a power of two.
  assert property (@(posedge clk_i) disable iff (!rst_ni) en_i |-> 32'(addr_i) < DEPTH)
  else $error("cedar_ram_1rw: address beyond DEPTH");

endmodule
