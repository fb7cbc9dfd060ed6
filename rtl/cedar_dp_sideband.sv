// cedar_dp_sideband: the side-band delay line of a recursive datapath stage. It carries the
// fields that travel with a sample (tick, valid, slot, markers) beside the stage's arithmetic,
// one register rank per cycle, and shows every rank, so each cycle of the stage reads the
// fields of the sample it is working on. Every rank resets to zero.
module cedar_dp_sideband #(
    parameter int unsigned RANKS = cedar_pkg::STAGE_CYCLES,
    // The fields of one sample, as a packed struct (or a plain vector).
    parameter type sideband_t = logic
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // The fields of the sample entering the stage in this cycle.
    input  sideband_t sideband_i,
    // Rank r holds the fields of the sample that entered r cycles ago.
    output sideband_t rank_o    [1:RANKS]
);

  if (RANKS < 1) begin : gen_ranks_check
    $error("cedar_dp_sideband: RANKS must be at least 1");
  end

  sideband_t rank_q[1:RANKS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int rank = 1; rank <= RANKS; rank++) begin
        rank_q[rank] <= '0;
      end
    end else begin
      rank_q[1] <= sideband_i;
      for (int rank = 2; rank <= RANKS; rank++) begin
        rank_q[rank] <= rank_q[rank-1];
      end
    end
  end

  assign rank_o = rank_q;

  // -------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------

  for (genvar rank = 1; rank <= RANKS; rank++) begin : gen_delay_check
    // Out of reset for the whole trip, rank r is the input of r cycles before, unchanged.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rst_ni [* (rank + 1)] |-> rank_o[rank] == $past(
        sideband_i, rank
    ))
    else $error("cedar_dp_sideband: rank %0d is not the input of %0d cycles before", rank, rank);
  end

endmodule
