// cedar_wave_rings: the two history rings, each a 256-row one-port RAM, with the port
// multiplexers: the live ring takes the row write, the ring being read takes the readout's
// reads. rd_data_o is the row read in the previous cycle.
module cedar_wave_rings #(
    parameter  cedar_wave_pkg::wave_cfg_t CFG   = cedar_wave_pkg::WAVE_CFG_DEFAULT,
    localparam int unsigned               ROW_W = int'(CFG.channels) * cedar_pkg::SAMPLE_W
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  wr_en_i,
    input  logic                                  wr_ring_i,
    input  logic [cedar_wave_pkg::ROW_ADDR_W-1:0] wr_addr_i,
    input  logic [                     ROW_W-1:0] wr_row_i,
    input  logic                                  rd_en_i,
    input  logic                                  rd_ring_i,
    input  logic [cedar_wave_pkg::ROW_ADDR_W-1:0] rd_addr_i,
    output logic [                     ROW_W-1:0] rd_data_o
);

  localparam int unsigned ADDR_W = cedar_wave_pkg::ROW_ADDR_W;

  logic [ROW_W-1:0] ring_rd_data[2];
  logic             rd_ring_q;

  for (genvar ring = 0; ring < 2; ring++) begin : gen_ring
    logic              write;
    logic              read;
    logic [ADDR_W-1:0] addr;

    assign write = wr_en_i && (wr_ring_i == 1'(ring));
    assign read  = rd_en_i && (rd_ring_i == 1'(ring));
    assign addr  = write ? wr_addr_i : rd_addr_i;

    cedar_ram_1rw #(
        .WIDTH(ROW_W),
        .DEPTH(cedar_wave_pkg::RING_ROWS)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (write || read),
        .we_i     (write),
        .addr_i   (addr),
        .wr_data_i(wr_row_i),
        .rd_data_o(ring_rd_data[ring])
    );
  end

  // The ring index is registered with the read, so the multiplexer follows the macros.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ring_q <= 1'b0;
    end else if (rd_en_i) begin
      rd_ring_q <= rd_ring_i;
    end
  end

  assign rd_data_o = ring_rd_data[rd_ring_q];

  // The readout never touches the ring being written: a window lies in a ring no longer live.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(wr_en_i && rd_en_i && wr_ring_i == rd_ring_i))
  else $error("cedar_wave_rings: read and write of one ring in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({wr_en_i, rd_en_i}))
  else $error("cedar_wave_rings: unknown enable");

endmodule
