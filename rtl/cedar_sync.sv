// cedar_sync: multi-flop synchronizer for signals that arrive asynchronously to clk_i.
// Every synchronizer flop of the design lives here, so CDC review and layout constraints
// find all of them under one module name.
module cedar_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = cedar_pkg::SYNC_STAGES,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  // Fewer than two stages gives no settling time for a metastable first flop.
  if (STAGES < 2) begin : gen_stages_check
    $error("cedar_sync: STAGES must be at least 2");
  end
  if (WIDTH < 1) begin : gen_width_check
    $error("cedar_sync: WIDTH must be at least 1");
  end

  // Each bit is synchronized on its own: a multi-bit input is only coherent at the output if
  // the source changes one bit at a time (Gray code) or holds its value for STAGES+1 cycles.
  logic [WIDTH-1:0] stage_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_q[stage] <= RESET_VALUE;
      end
    end else begin
      stage_q[0] <= data_i;
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign data_o = stage_q[STAGES-1];

  // A reset seen at an edge has cleared every stage by the next one, whatever the power-up state.
  assert property (@(posedge clk_i) !rst_ni |=> data_o == RESET_VALUE)
  else $error("cedar_sync: output differs from RESET_VALUE after reset");

endmodule
