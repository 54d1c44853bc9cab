// Gain, phase-to-amplitude and upconversion of one lane.
// The gained pair is turned by the quadrant, rotated by the small residual
// angle and multiplied by the cosine and sine of the table point, all in one
// sum that is rounded once and saturated. Seven stages, the phase joins at the
// third.
module hk_nco_mix (
    clk,
    rst_n,
    time_restart,
    lane_i,
    lane_q,
    lane_gain,
    lane_phase,
    lane_x
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire time_restart;
  input signed [HK_INT_W-1:0] lane_i;
  input signed [HK_INT_W-1:0] lane_q;
  input wire [HK_GAIN_W-1:0] lane_gain;
  // The phase bits below the residual are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HK_PHASE_W-1:0] lane_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg signed [HK_X_W-1:0] lane_x;

  localparam integer GAIN_PART_W = HK_GAIN_W + 1 + HK_NCO_SPLIT + 1;
  localparam integer GAIN_SUM_W = HK_GAIN_W + 1 + HK_INT_W;
  localparam integer DELTA_PROD_W = HK_NCO_RES_W + 2 + HK_GAIN_W;
  localparam integer ERR_PROD_W = HK_NCO_DELTA_W + HK_NCO_ROT_W;
  localparam integer TAB_PART_W = HK_NCO_ROT_W + HK_NCO_SPLIT + 1;
  localparam integer ERR_TAB_W = HK_NCO_ERR_W + HK_NCO_TAB_W + 1;
  localparam integer TAB_HALF_W = HK_NCO_TAB_W - HK_NCO_SPLIT;
  localparam integer ROT_SHIFT = HK_NCO_SPLIT + HK_NCO_ROT_SCALE;
  localparam signed [GAIN_SUM_W-1:0] GAIN_ROUND = 1 <<< (HK_NCO_GAIN_SHIFT - 1);
  localparam integer DELTA_OFFSET_INT = (1 << (HK_NCO_DELTA_SHIFT - 1))
      - ((1 << HK_NCO_RES_W) - 1) * HK_NCO_DELTA_GAIN;
  localparam integer DELTA_STEP_INT = 2 * HK_NCO_DELTA_GAIN;
  localparam integer DELTA_STEP_W = DELTA_PROD_W - HK_NCO_RES_W - 1;
  localparam signed [DELTA_STEP_W-1:0] DELTA_STEP = DELTA_STEP_INT[DELTA_STEP_W-1:0];
  localparam signed [DELTA_PROD_W-1:0] DELTA_OFFSET = DELTA_OFFSET_INT[DELTA_PROD_W-1:0];
  localparam signed [ERR_PROD_W-1:0] ERR_ROUND = 1 <<< (HK_NCO_ERR_SHIFT - 1);
  localparam signed [HK_NCO_ACC_W-1:0] X_ROUND = 1 <<< (HK_NCO_X_SHIFT - 1);
  localparam signed [HK_NCO_XFULL_W-1:0] X_MAX = (1 <<< (HK_X_W - 1)) - 1;
  localparam signed [HK_NCO_XFULL_W-1:0] X_MIN = -(1 <<< (HK_X_W - 1));
  localparam [1:0] QUADRANT0 = 0;
  localparam [1:0] QUADRANT1 = 1;
  localparam [1:0] QUADRANT2 = 2;
  localparam integer STAGES = 7;

  reg signed [GAIN_PART_W-1:0] i_hi_s1;
  reg signed [GAIN_PART_W-1:0] i_lo_s1;
  reg signed [GAIN_PART_W-1:0] q_hi_s1;
  reg signed [GAIN_PART_W-1:0] q_lo_s1;
  reg signed [HK_NCO_GAIN_IQ_W-1:0] i_gain_s2;
  reg signed [HK_NCO_GAIN_IQ_W-1:0] q_gain_s2;
  reg signed [HK_NCO_ROT_W-1:0] i_rot_s3;
  reg signed [HK_NCO_ROT_W-1:0] q_rot_s3;
  reg [HK_NCO_TAB_W-1:0] cosine_s3;
  reg [HK_NCO_TAB_W-1:0] sine_s3;
  reg signed [HK_NCO_DELTA_W-1:0] delta_s3;
  reg signed [HK_NCO_ROT_W-1:0] i_rot_s4;
  reg signed [HK_NCO_ROT_W-1:0] q_rot_s4;
  reg [HK_NCO_TAB_W-1:0] cosine_s4;
  reg [HK_NCO_TAB_W-1:0] sine_s4;
  reg signed [HK_NCO_ERR_W-1:0] i_err_s4;
  reg signed [HK_NCO_ERR_W-1:0] q_err_s4;
  reg signed [TAB_PART_W-1:0] ic_hi_s5;
  reg signed [TAB_PART_W-1:0] ic_lo_s5;
  reg signed [TAB_PART_W-1:0] qs_hi_s5;
  reg signed [TAB_PART_W-1:0] qs_lo_s5;
  reg signed [ERR_TAB_W-1:0] qc_err_s5;
  reg signed [ERR_TAB_W-1:0] is_err_s5;
  reg signed [HK_NCO_XFULL_W-1:0] x_full_s6;
  reg signed [HK_NCO_ROT_W-1:0] i_turn;
  reg signed [HK_NCO_ROT_W-1:0] q_turn;
  reg [STAGES-1:1] restart_d;
  wire flush;

  wire signed [HK_GAIN_W:0] gain_signed;
  wire signed [HK_NCO_SPLIT:0] i_hi_part;
  wire signed [HK_NCO_SPLIT:0] i_lo_part;
  wire signed [HK_NCO_SPLIT:0] q_hi_part;
  wire signed [HK_NCO_SPLIT:0] q_lo_part;
  // Low bits are rounded away, top bits are guard bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [GAIN_SUM_W-1:0] i_gain_sum;
  wire signed [GAIN_SUM_W-1:0] q_gain_sum;
  wire signed [DELTA_PROD_W-1:0] delta_sum;
  wire signed [ERR_PROD_W-1:0] i_err_sum;
  wire signed [ERR_PROD_W-1:0] q_err_sum;
  wire signed [HK_NCO_ACC_W-1:0] acc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HK_NCO_ADDR_W-1:0] address;
  wire [HK_NCO_TAB_W-1:0] cosine;
  wire [HK_NCO_TAB_W-1:0] sine;
  wire signed [HK_NCO_RES_W:0] residual;
  wire signed [DELTA_PROD_W-1:0] delta_product;
  wire signed [ERR_PROD_W-1:0] i_err_product;
  wire signed [ERR_PROD_W-1:0] q_err_product;
  wire signed [TAB_HALF_W:0] cosine_hi;
  wire signed [HK_NCO_SPLIT:0] cosine_lo;
  wire signed [TAB_HALF_W:0] sine_hi;
  wire signed [HK_NCO_SPLIT:0] sine_lo;
  wire signed [HK_NCO_TAB_W:0] cosine_signed;
  wire signed [HK_NCO_TAB_W:0] sine_signed;

  // Gain partial products, I and Q split at bit 9
  assign gain_signed = {1'b0, lane_gain};
  assign i_hi_part   = {lane_i[HK_INT_W-1], lane_i[HK_INT_W-1:HK_NCO_SPLIT]};
  assign i_lo_part   = {1'b0, lane_i[HK_NCO_SPLIT-1:0]};
  assign q_hi_part   = {lane_q[HK_INT_W-1], lane_q[HK_INT_W-1:HK_NCO_SPLIT]};
  assign q_lo_part   = {1'b0, lane_q[HK_NCO_SPLIT-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_hi_s1 <= 0;
      i_lo_s1 <= 0;
      q_hi_s1 <= 0;
      q_lo_s1 <= 0;
    end else begin
      i_hi_s1 <= gain_signed * i_hi_part;
      i_lo_s1 <= gain_signed * i_lo_part;
      q_hi_s1 <= gain_signed * q_hi_part;
      q_lo_s1 <= gain_signed * q_lo_part;
    end
  end

  // Gained pair
  assign i_gain_sum = ({{(GAIN_SUM_W - GAIN_PART_W) {i_hi_s1[GAIN_PART_W-1]}}, i_hi_s1} <<< HK_NCO_SPLIT)
      + {{(GAIN_SUM_W - GAIN_PART_W) {i_lo_s1[GAIN_PART_W-1]}}, i_lo_s1} + GAIN_ROUND;
  assign q_gain_sum = ({{(GAIN_SUM_W - GAIN_PART_W) {q_hi_s1[GAIN_PART_W-1]}}, q_hi_s1} <<< HK_NCO_SPLIT)
      + {{(GAIN_SUM_W - GAIN_PART_W) {q_lo_s1[GAIN_PART_W-1]}}, q_lo_s1} + GAIN_ROUND;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_gain_s2 <= 0;
      q_gain_s2 <= 0;
    end else begin
      i_gain_s2 <= i_gain_sum[HK_NCO_GAIN_SHIFT+HK_NCO_GAIN_IQ_W-1:HK_NCO_GAIN_SHIFT];
      q_gain_s2 <= q_gain_sum[HK_NCO_GAIN_SHIFT+HK_NCO_GAIN_IQ_W-1:HK_NCO_GAIN_SHIFT];
    end
  end

  // Quadrant turn
  always @(*) begin
    case (lane_phase[HK_PHASE_W-1:HK_PHASE_W-2])
      QUADRANT0: begin
        i_turn = i_gain_s2;
        q_turn = q_gain_s2;
      end
      QUADRANT1: begin
        i_turn = -q_gain_s2;
        q_turn = i_gain_s2;
      end
      QUADRANT2: begin
        i_turn = -i_gain_s2;
        q_turn = -q_gain_s2;
      end
      default: begin
        i_turn = q_gain_s2;
        q_turn = -i_gain_s2;
      end
    endcase
  end

  // Table point and residual angle
  assign address = lane_phase[HK_PHASE_W-3:HK_PHASE_W-2-HK_NCO_ADDR_W];

  hk_nco_table u_cosine (
      .table_addr (address),
      .table_value(cosine)
  );

  hk_nco_table u_sine (
      .table_addr (~address),
      .table_value(sine)
  );

  // delta = rsh((2 p - 4095) * 25736, 14), with the bias and the rounding
  // folded into one constant so that no add comes before the multiply
  assign residual = {
    1'b0, lane_phase[HK_PHASE_W-3-HK_NCO_ADDR_W:HK_PHASE_W-2-HK_NCO_ADDR_W-HK_NCO_RES_W]
  };
  assign delta_product = residual * DELTA_STEP;
  assign delta_sum = delta_product + DELTA_OFFSET;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_rot_s3  <= 0;
      q_rot_s3  <= 0;
      cosine_s3 <= 0;
      sine_s3   <= 0;
      delta_s3  <= 0;
    end else begin
      i_rot_s3  <= i_turn;
      q_rot_s3  <= q_turn;
      cosine_s3 <= cosine;
      sine_s3   <= sine;
      delta_s3  <= delta_sum[HK_NCO_DELTA_SHIFT+HK_NCO_DELTA_W-1:HK_NCO_DELTA_SHIFT];
    end
  end

  // First-order rotation terms
  assign i_err_product = delta_s3 * i_rot_s3;
  assign q_err_product = delta_s3 * q_rot_s3;
  assign i_err_sum = i_err_product + ERR_ROUND;
  assign q_err_sum = q_err_product + ERR_ROUND;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_rot_s4  <= 0;
      q_rot_s4  <= 0;
      cosine_s4 <= 0;
      sine_s4   <= 0;
      i_err_s4  <= 0;
      q_err_s4  <= 0;
    end else begin
      i_rot_s4  <= i_rot_s3;
      q_rot_s4  <= q_rot_s3;
      cosine_s4 <= cosine_s3;
      sine_s4   <= sine_s3;
      i_err_s4  <= i_err_sum[HK_NCO_ERR_SHIFT+HK_NCO_ERR_W-1:HK_NCO_ERR_SHIFT];
      q_err_s4  <= q_err_sum[HK_NCO_ERR_SHIFT+HK_NCO_ERR_W-1:HK_NCO_ERR_SHIFT];
    end
  end

  // Table products, the table words split at bit 9
  assign cosine_hi = {1'b0, cosine_s4[HK_NCO_TAB_W-1:HK_NCO_SPLIT]};
  assign cosine_lo = {1'b0, cosine_s4[HK_NCO_SPLIT-1:0]};
  assign sine_hi = {1'b0, sine_s4[HK_NCO_TAB_W-1:HK_NCO_SPLIT]};
  assign sine_lo = {1'b0, sine_s4[HK_NCO_SPLIT-1:0]};
  assign cosine_signed = {1'b0, cosine_s4};
  assign sine_signed = {1'b0, sine_s4};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_hi_s5  <= 0;
      ic_lo_s5  <= 0;
      qs_hi_s5  <= 0;
      qs_lo_s5  <= 0;
      qc_err_s5 <= 0;
      is_err_s5 <= 0;
    end else begin
      ic_hi_s5  <= i_rot_s4 * cosine_hi;
      ic_lo_s5  <= i_rot_s4 * cosine_lo;
      qs_hi_s5  <= q_rot_s4 * sine_hi;
      qs_lo_s5  <= q_rot_s4 * sine_lo;
      qc_err_s5 <= q_err_s4 * cosine_signed;
      is_err_s5 <= i_err_s4 * sine_signed;
    end
  end

  // One sum, rounded once
  assign acc = (extend_part(
      ic_hi_s5
  ) <<< ROT_SHIFT) + (extend_part(
      ic_lo_s5
  ) <<< HK_NCO_ROT_SCALE) - (extend_part(
      qs_hi_s5
  ) <<< ROT_SHIFT) - (extend_part(
      qs_lo_s5
  ) <<< HK_NCO_ROT_SCALE) - extend_err(
      qc_err_s5
  ) - extend_err(
      is_err_s5
  ) + X_ROUND;

  function signed [HK_NCO_ACC_W-1:0] extend_part;
    input signed [TAB_PART_W-1:0] value;
    extend_part = {{(HK_NCO_ACC_W - TAB_PART_W) {value[TAB_PART_W-1]}}, value};
  endfunction

  function signed [HK_NCO_ACC_W-1:0] extend_err;
    input signed [ERR_TAB_W-1:0] value;
    extend_err = {{(HK_NCO_ACC_W - ERR_TAB_W) {value[ERR_TAB_W-1]}}, value};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) x_full_s6 <= 0;
    else x_full_s6 <= acc[HK_NCO_ACC_W-1:HK_NCO_X_SHIFT];
  end

  // Restart flush
  // The stages are not cleared at a load. Instead lane_x is held at zero for
  // the seven cycles in which data from before the load drains out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart_d <= 0;
    else restart_d <= {restart_d[STAGES-2:1], time_restart};
  end

  assign flush = time_restart | (|restart_d);

  // Saturation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_x <= 0;
    else if (flush) lane_x <= 0;
    else if (x_full_s6 > X_MAX) lane_x <= X_MAX[HK_X_W-1:0];
    else if (x_full_s6 < X_MIN) lane_x <= X_MIN[HK_X_W-1:0];
    else lane_x <= x_full_s6[HK_X_W-1:0];
  end

endmodule
