// cedar_tsync_filter: the time pulse pin through the synchronizer wrapper, the active-edge
// select and a minimum-width glitch filter. Marks the first cycle of a run of the active level
// (the run start, whose local time the edge timing latches), the confirmed active edge and
// every run that ended before the filter width.
module cedar_tsync_filter (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                pulse_i,
    // Settings: active edge, filter width minus one, restart on a change of the active edge.
    input  logic                                falling_i,
    input  logic [cedar_tsync_pkg::WIDTH_W-1:0] width_m1_i,
    input  logic                                restart_i,
    // Events.
    output logic                                run_start_o,
    output logic                                run_active_o,
    output logic                                edge_o,
    output logic                                glitch_o,
    output logic                                level_o
);

  localparam int unsigned WIDTH_W = cedar_tsync_pkg::WIDTH_W;

  logic               synced;
  logic               active;
  logic               filtered_q;
  logic [WIDTH_W-1:0] run_count_q;
  logic               edge_q;
  logic               glitch_q;
  logic               differs;
  logic               run_done;

  cedar_sync #(
      .WIDTH      (1),
      .STAGES     (cedar_pkg::SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_pulse_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(pulse_i),
      .data_o(synced)
  );

  // With the falling edge selected the level is inverted, so the active edge is always a rise.
  assign active   = synced ^ falling_i;
  assign differs  = (active != filtered_q);
  // A width lowered below a run's count completes that run at once.
  assign run_done = differs && (run_count_q >= width_m1_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filtered_q  <= 1'b0;
      run_count_q <= '0;
      edge_q      <= 1'b0;
      glitch_q    <= 1'b0;
    end else if (restart_i) begin
      // A new active edge: take the level as it now reads, so the change itself is no edge.
      filtered_q  <= active;
      run_count_q <= '0;
      edge_q      <= 1'b0;
      glitch_q    <= 1'b0;
    end else if (run_done) begin
      filtered_q  <= active;
      run_count_q <= '0;
      edge_q      <= active;
      glitch_q    <= 1'b0;
    end else if (differs) begin
      run_count_q <= run_count_q + WIDTH_W'(1);
      edge_q      <= 1'b0;
      glitch_q    <= 1'b0;
    end else begin
      run_count_q <= '0;
      edge_q      <= 1'b0;
      glitch_q    <= (run_count_q != '0);
    end
  end

  assign run_start_o  = !restart_i && active && !filtered_q && (run_count_q == '0);
  assign run_active_o = !restart_i && active && !filtered_q;
  assign edge_o       = edge_q;
  assign glitch_o     = glitch_q;
  assign level_o      = filtered_q;

  // The edge event follows the rise of the filtered level, in the cycle it shows.
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_o |-> level_o && $past(!level_o))
  else $error("cedar_tsync_filter: edge without a rise of the filtered level");
  // The filtered level changes only after a full run or at a restart.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      level_o
  ) |-> $past(
      run_done || restart_i
  ))
  else $error("cedar_tsync_filter: filtered level changed inside a run");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(edge_o && glitch_o))
  else $error("cedar_tsync_filter: edge and glitch in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_start_o |-> run_active_o)
  else $error("cedar_tsync_filter: run start outside an active run");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(synced))
  else $error("cedar_tsync_filter: unknown synchronized level");

endmodule
