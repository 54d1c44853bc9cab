// Power accumulator of one observation channel.
// Each decimated pair is squared as three 12-bit partial products, summed to
// I^2 + Q^2 and added into a 64-bit sum in two 32-bit halves on consecutive
// cycles. The first four decimated samples after a start are skipped and the
// next LENGTH + 1 are summed, the first of them loading the sum.
module hk_obs_power (
    clk,
    rst_n,
    power_start,
    power_length,
    power_i,
    power_q,
    power_valid,
    power_first,
    power_sum,
    power_settled
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_obs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SPLIT = 12;
  localparam integer HIGH_W = HK_OBS_MAG_W - SPLIT;
  localparam integer WORD_W = HK_OBS_POWER_W / 2;
  localparam integer REMAIN_W = HK_OBS_LENGTH_W + 1;
  localparam integer SKIP_W = 3;
  localparam integer SKIP_AFTER_FIRST_INT = HK_OBS_SKIP - 1;
  localparam [SKIP_W-1:0] SKIP_AFTER_FIRST = SKIP_AFTER_FIRST_INT[SKIP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire power_start;
  input wire [HK_OBS_LENGTH_W-1:0] power_length;
  input wire [HK_OBS_U_W-1:0] power_i;
  input wire [HK_OBS_U_W-1:0] power_q;
  input wire power_valid;
  input wire power_first;
  output wire [HK_OBS_POWER_W-1:0] power_sum;
  output reg power_settled;

  // Magnitudes, |u| is at most 8388352 and fits 23 bits
  reg [HK_OBS_MAG_W-1:0] mag_i;
  reg [HK_OBS_MAG_W-1:0] mag_q;
  reg valid_s1;
  reg first_s1;
  wire [HK_OBS_MAG_W-1:0] neg_i = -power_i[HK_OBS_MAG_W-1:0];
  wire [HK_OBS_MAG_W-1:0] neg_q = -power_q[HK_OBS_MAG_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_i <= {HK_OBS_MAG_W{1'b0}};
      mag_q <= {HK_OBS_MAG_W{1'b0}};
      valid_s1 <= 1'b0;
      first_s1 <= 1'b0;
    end else begin
      if (power_valid) begin
        mag_i <= power_i[HK_OBS_U_W-1] ? neg_i : power_i[HK_OBS_MAG_W-1:0];
        mag_q <= power_q[HK_OBS_U_W-1] ? neg_q : power_q[HK_OBS_MAG_W-1:0];
      end
      valid_s1 <= power_valid;
      first_s1 <= power_first;
    end
  end

  // Partial products
  wire [HIGH_W-1:0] high_i = mag_i[HK_OBS_MAG_W-1:SPLIT];
  wire [SPLIT-1:0] low_i = mag_i[SPLIT-1:0];
  wire [HIGH_W-1:0] high_q = mag_q[HK_OBS_MAG_W-1:SPLIT];
  wire [SPLIT-1:0] low_q = mag_q[SPLIT-1:0];
  reg [2*HIGH_W-1:0] hh_i;
  reg [HIGH_W+SPLIT-1:0] hl_i;
  reg [2*SPLIT-1:0] ll_i;
  reg [2*HIGH_W-1:0] hh_q;
  reg [HIGH_W+SPLIT-1:0] hl_q;
  reg [2*SPLIT-1:0] ll_q;
  reg valid_s2;
  reg first_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hh_i <= {2 * HIGH_W{1'b0}};
      hl_i <= {HIGH_W + SPLIT{1'b0}};
      ll_i <= {2 * SPLIT{1'b0}};
      hh_q <= {2 * HIGH_W{1'b0}};
      hl_q <= {HIGH_W + SPLIT{1'b0}};
      ll_q <= {2 * SPLIT{1'b0}};
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
    end else begin
      if (valid_s1) begin
        hh_i <= high_i * high_i;
        hl_i <= high_i * low_i;
        ll_i <= low_i * low_i;
        hh_q <= high_q * high_q;
        hl_q <= high_q * low_q;
        ll_q <= low_q * low_q;
      end
      valid_s2 <= valid_s1;
      first_s2 <= first_s1;
    end
  end

  // Squares, the high and low products do not overlap
  wire [HK_OBS_SQUARE_W-1:0] cross_i = {
    {(HK_OBS_SQUARE_W - HIGH_W - 2 * SPLIT - 1) {1'b0}}, hl_i, {(SPLIT + 1) {1'b0}}
  };
  wire [HK_OBS_SQUARE_W-1:0] cross_q = {
    {(HK_OBS_SQUARE_W - HIGH_W - 2 * SPLIT - 1) {1'b0}}, hl_q, {(SPLIT + 1) {1'b0}}
  };
  reg [HK_OBS_SQUARE_W-1:0] square_i;
  reg [HK_OBS_SQUARE_W-1:0] square_q;
  reg valid_s3;
  reg first_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_i <= {HK_OBS_SQUARE_W{1'b0}};
      square_q <= {HK_OBS_SQUARE_W{1'b0}};
      valid_s3 <= 1'b0;
      first_s3 <= 1'b0;
    end else begin
      if (valid_s2) begin
        square_i <= {hh_i, ll_i} + cross_i;
        square_q <= {hh_q, ll_q} + cross_q;
      end
      valid_s3 <= valid_s2;
      first_s3 <= first_s2;
    end
  end

  // I^2 + Q^2
  reg [HK_OBS_TERM_W-1:0] term;
  reg valid_s4;
  reg first_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term <= {HK_OBS_TERM_W{1'b0}};
      valid_s4 <= 1'b0;
      first_s4 <= 1'b0;
    end else begin
      if (valid_s3) term <= {1'b0, square_i} + {1'b0, square_q};
      valid_s4 <= valid_s3;
      first_s4 <= first_s3;
    end
  end

  // Skip, count and low half of the sum
  reg [SKIP_W-1:0] skip;
  reg [REMAIN_W-1:0] remain;
  reg load_next;
  reg [WORD_W-1:0] sum_low;
  reg [WORD_W-1:0] sum_high;
  reg sum_carry;
  reg [HK_OBS_TERM_W-WORD_W-1:0] term_high;
  reg high_pending;
  reg high_load;
  wire add_term = valid_s4 & ~first_s4 & (skip == {SKIP_W{1'b0}}) & (remain != {REMAIN_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip <= {SKIP_W{1'b0}};
      remain <= {REMAIN_W{1'b0}};
      load_next <= 1'b0;
      sum_low <= {WORD_W{1'b0}};
      sum_carry <= 1'b0;
      term_high <= {(HK_OBS_TERM_W - WORD_W) {1'b0}};
      high_pending <= 1'b0;
      high_load <= 1'b0;
    end else begin
      high_pending <= add_term;

      if (valid_s4 & first_s4) begin
        skip <= SKIP_AFTER_FIRST;
        remain <= {1'b0, power_length} + 1'b1;
        load_next <= 1'b1;
      end else if (valid_s4 & (skip != {SKIP_W{1'b0}})) begin
        skip <= skip - 1'b1;
      end else if (add_term) begin
        remain <= remain - 1'b1;
        load_next <= 1'b0;
      end

      if (add_term) begin
        {sum_carry, sum_low} <= {1'b0, load_next ? {WORD_W{1'b0}} : sum_low} +
            {1'b0, term[WORD_W-1:0]};
        term_high <= term[HK_OBS_TERM_W-1:WORD_W];
        high_load <= load_next;
      end
    end
  end

  // High half, one cycle behind
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_high <= {WORD_W{1'b0}};
    end else if (high_pending) begin
      sum_high <= (high_load ? {WORD_W{1'b0}} : sum_high) +
          {{(2 * WORD_W - HK_OBS_TERM_W) {1'b0}}, term_high} + {{(WORD_W - 1) {1'b0}}, sum_carry};
    end
  end

  assign power_sum = {sum_high, sum_low};

  // Settled once the last term of the running measurement is in both halves
  reg last_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_settled <= 1'b0;
      last_pending  <= 1'b0;
    end else begin
      last_pending <= add_term & (remain == {{(REMAIN_W - 1) {1'b0}}, 1'b1});
      if (power_start | (valid_s4 & first_s4)) power_settled <= 1'b0;
      else if (last_pending) power_settled <= 1'b1;
    end
  end

endmodule
