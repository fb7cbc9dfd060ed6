// cedar_tsync_mission_time: mission time {seconds, fraction}. The seconds count takes the
// value flight software wrote for the pulse or increments; the fraction is the top of a 60-bit
// accumulator stepped every cycle by 2^(32+F) / period, held below one second, restarted at each
// pulse so that mission time never goes backwards. The step comes from a sequential divider.
module cedar_tsync_mission_time #(
    parameter int unsigned SUB_BITS = 26,
    parameter logic [31:0] STEP_RESET = cedar_tsync_pkg::step_of(32'd400_000_000, 5'd26)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  pe_valid_i,
    input  cedar_tsync_pkg::pulse_class_e         pe_class_i,
    input  logic                           [31:0] pe_period_i,
    // SECONDS_NEXT and its load pending flag; taken at a pulse that is not early.
    input  logic                           [31:0] seconds_next_i,
    input  logic                                  load_pending_i,
    output logic                                  load_taken_o,
    output logic                           [31:0] seconds_o,
    output logic                                  loaded_o,
    output logic                           [31:0] step_o,
    output cedar_tsync_pkg::mission_time_t        mission_time_o
);

  import cedar_tsync_pkg::*;

  localparam logic [1:0] INT_SATURATED = 2'b11;
  // 2 integer bits and the fraction bits above the low half.
  localparam int unsigned ACC_HIGH_W = SUB_BITS + 2;
  localparam int unsigned SHOWN_LOW_W = 32 - SUB_BITS;

  logic          [          31:0] seconds_q;
  logic                           loaded_q;
  logic          [ ACC_LOW_W-1:0] acc_low_q;
  logic          [ACC_HIGH_W-1:0] acc_high_q;
  logic          [          31:0] step_q;
  logic          [          31:0] carry_limit_q;
  mission_time_t                  mission_time_q;
  logic                           second_start;
  logic                           carry;
  logic                           saturated;
  logic          [           1:0] acc_int;
  logic          [ ACC_LOW_W-1:0] low_sum;
  logic          [ACC_HIGH_W-1:0] high_sum;
  logic          [ACC_HIGH_W-1:0] high_less_second;
  logic          [          31:0] fraction;
  logic                           div_start;
  logic                           div_busy;
  logic                           div_done;
  logic          [          31:0] quotient;

  assign second_start = pe_valid_i && (pe_class_i != CLASS_EARLY);
  assign acc_int = acc_high_q[ACC_HIGH_W-1-:2];
  assign saturated = (acc_int == INT_SATURATED);
  // The low half's carry out of this cycle's add, found by a compare with 2^32 - step instead
  // of the add itself, so both halves step in the same cycle.
  assign carry = (acc_low_q >= carry_limit_q);
  assign low_sum = acc_low_q + step_q;
  assign high_sum = acc_high_q + ACC_HIGH_W'(carry);
  assign high_less_second = {acc_int - 2'd1, acc_high_q[ACC_HIGH_W-3:0]} + ACC_HIGH_W'(carry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seconds_q  <= '0;
      loaded_q   <= 1'b0;
      acc_low_q  <= '0;
      acc_high_q <= '0;
    end else if (second_start) begin
      seconds_q <= load_pending_i ? seconds_next_i : seconds_q + 32'd1;
      loaded_q  <= load_pending_i;
      if (pe_class_i == CLASS_MISSING && acc_int != 2'd0) begin
        // Generated after the fraction reached one second: keep the time run since then.
        acc_low_q  <= low_sum;
        acc_high_q <= high_less_second;
      end else begin
        acc_low_q  <= '0;
        acc_high_q <= '0;
      end
    end else if (!saturated) begin
      acc_low_q  <= low_sum;
      acc_high_q <= high_sum;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Step: 2^58 / measured period of each good pulse
  // ---------------------------------------------------------------------------------------
  assign div_start = pe_valid_i && (pe_class_i == CLASS_GOOD);

  cedar_tsync_divider #(
      .SUB_BITS(SUB_BITS)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .period_i  (pe_period_i),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .quotient_o(quotient)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q        <= STEP_RESET;
      carry_limit_q <= 32'd0 - STEP_RESET;
    end else if (div_done) begin
      step_q        <= quotient;
      carry_limit_q <= 32'd0 - quotient;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output: the fraction stops just below one second
  // ---------------------------------------------------------------------------------------
  assign fraction = (acc_int != 2'd0) ? FRACTION_MAX :
      {acc_high_q[ACC_HIGH_W-3:0], acc_low_q[ACC_LOW_W-1-:SHOWN_LOW_W]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mission_time_q <= '0;
    end else begin
      mission_time_q <= '{seconds: seconds_q, fraction: fraction};
    end
  end

  assign load_taken_o   = second_start && load_pending_i;
  assign seconds_o      = seconds_q;
  assign loaded_o       = loaded_q;
  assign step_o         = step_q;
  assign mission_time_o = mission_time_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Mission time never goes backwards, except two cycles after a pulse that loads seconds
  // (seconds_q takes the pulse's value one cycle after it, mission_time_q one cycle later),
  // and, in the same cycle after a pulse that counts the seconds on from 0xFFFFFFFF, by the
  // wrap of the seconds count to 0 and nothing else.
  logic loaded_start_q;
  logic loaded_start_d_q;
  logic wrap_start_q;
  logic wrap_start_d_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_start_q   <= 1'b0;
      loaded_start_d_q <= 1'b0;
      wrap_start_q     <= 1'b0;
      wrap_start_d_q   <= 1'b0;
    end else begin
      loaded_start_q   <= second_start && load_pending_i;
      loaded_start_d_q <= loaded_start_q;
      wrap_start_q     <= second_start && !load_pending_i && (seconds_q == '1);
      wrap_start_d_q   <= wrap_start_q;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !loaded_start_d_q && !wrap_start_d_q |-> mission_time_q >= $past(
      mission_time_q
  ))
  else $error("cedar_tsync_mission_time: mission time went backwards");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && wrap_start_d_q |-> mission_time_q.seconds == '0 && $past(
      mission_time_q.seconds
  ) == '1)
  else $error("cedar_tsync_mission_time: seconds wrap other than 0xFFFFFFFF to 0");
  // The carry limit is always 2^32 - step, and the step is never zero.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   carry_limit_q == 32'd0 - step_q && step_q != '0)
  else $error("cedar_tsync_mission_time: carry limit out of step with the step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !div_busy)
  else $error("cedar_tsync_mission_time: good pulse while the divider is busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_int != 2'd0 |-> fraction == FRACTION_MAX)
  else $error("cedar_tsync_mission_time: fraction passed one second");

endmodule
