// cedar_reset_sync: reset synchronizer. The pad reset asserts the internal reset at once,
// without a clock; release is synchronized, so every flop leaves reset on the same edge,
// the SYNC_STAGES-th clock edge after the pad reset rises.
module cedar_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_sync_no
);

  localparam int unsigned STAGES = cedar_pkg::SYNC_STAGES;

  // A constant one shifted through the synchronizer, cleared asynchronously by the pad reset.
  cedar_sync #(
      .WIDTH      (1),
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_release_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(1'b1),
      .data_o(rst_sync_no)
  );

  // A pad reset seen at an edge holds the internal reset for the next STAGES edges at least.
  assert property (@(posedge clk_i) !rst_ni |=> !rst_sync_no [* STAGES])
  else $error("cedar_reset_sync: internal reset released too early");

endmodule
