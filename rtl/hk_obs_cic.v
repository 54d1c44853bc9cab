// Integrators, decimator, combs and normalization of the I and Q components.
// The five integrators run once per cycle on the block sums of hk_obs_presum
// and the combs once per decimated sample. Every 66-bit add is split into two
// 33-bit halves, with the high half one cycle behind and the carry or borrow
// registered in between, so no cycle holds more than a 34-bit carry chain.
// The marked first block clears each stage's history as it passes, and one
// set of marks and one decimator serve both components.
module hk_obs_cic (
    clk,
    rst_n,
    cic_in_i,
    cic_in_q,
    cic_in_first,
    cic_ratio_log2,
    cic_u_i,
    cic_u_q,
    cic_valid,
    cic_first
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_obs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;
  parameter integer IN_W = 26;

  localparam integer PARTS = 2;
  localparam integer ORDER = HK_OBS_ORDER;
  localparam integer HALF = HK_OBS_HALF_W;
  localparam integer LANE_LOG2_INT = $clog2(LANES);
  localparam [HK_OBS_RATIO_W-1:0] LANE_LOG2 = LANE_LOG2_INT[HK_OBS_RATIO_W-1:0];
  localparam integer BLOCK_W = HK_OBS_RATIO_MAX;
  localparam integer PICK_W = HK_OBS_U_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [IN_W-1:0] cic_in_i;
  input wire [IN_W-1:0] cic_in_q;
  input wire cic_in_first;
  input wire [HK_OBS_RATIO_W-1:0] cic_ratio_log2;
  output wire [HK_OBS_U_W-1:0] cic_u_i;
  output wire [HK_OBS_U_W-1:0] cic_u_q;
  output reg cic_valid;
  output reg cic_first;

  integer mark_stage;

  // First-block mark at each integrator
  reg first_mark[0:ORDER-1];
  reg low_first[0:ORDER-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (mark_stage = 0; mark_stage < ORDER; mark_stage = mark_stage + 1) begin
        first_mark[mark_stage] <= 1'b0;
      end
    end else begin
      first_mark[0] <= cic_in_first;
      for (mark_stage = 1; mark_stage < ORDER; mark_stage = mark_stage + 1) begin
        first_mark[mark_stage] <= first_mark[mark_stage-1];
      end
    end
  end

  always @(*) begin
    low_first[0] = cic_in_first;
    for (mark_stage = 1; mark_stage < ORDER; mark_stage = mark_stage + 1) begin
      low_first[mark_stage] = first_mark[mark_stage-1];
    end
  end

  // Decimation, the block index restarts at the first block
  wire [BLOCK_W-1:0] pick_mask = ~({BLOCK_W{1'b1}} << (cic_ratio_log2 - LANE_LOG2));
  reg [BLOCK_W-1:0] block_count;
  reg first_pending;
  wire last_first = first_mark[ORDER-1];
  wire [BLOCK_W-1:0] block_index = last_first ? {BLOCK_W{1'b0}} : block_count;
  wire pick = (block_index & pick_mask) == pick_mask;
  wire pick_first = last_first | first_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count   <= {BLOCK_W{1'b0}};
      first_pending <= 1'b0;
    end else begin
      block_count   <= block_index + 1'b1;
      first_pending <= pick_first & ~pick;
    end
  end

  // Comb marks, stage 0 holds the decimated integrator output
  reg comb_valid[0:ORDER];
  reg comb_valid_high[0:ORDER];
  reg comb_first[0:ORDER];
  reg comb_first_high[0:ORDER];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (mark_stage = 0; mark_stage <= ORDER; mark_stage = mark_stage + 1) begin
        comb_valid[mark_stage] <= 1'b0;
        comb_valid_high[mark_stage] <= 1'b0;
        comb_first[mark_stage] <= 1'b0;
        comb_first_high[mark_stage] <= 1'b0;
      end
    end else begin
      comb_valid[0] <= pick;
      comb_valid_high[0] <= comb_valid[0];
      comb_first[0] <= pick_first;
      comb_first_high[0] <= comb_first[0];
      for (mark_stage = 0; mark_stage < ORDER; mark_stage = mark_stage + 1) begin
        comb_valid[mark_stage+1] <= comb_valid[mark_stage];
        comb_valid_high[mark_stage+1] <= comb_valid_high[mark_stage];
        comb_first[mark_stage+1] <= comb_first[mark_stage];
        comb_first_high[mark_stage+1] <= comb_first_high[mark_stage];
      end
    end
  end

  // Normalization marks
  reg window_valid;
  reg window_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid <= 1'b0;
      window_first <= 1'b0;
      cic_valid <= 1'b0;
      cic_first <= 1'b0;
    end else begin
      window_valid <= comb_valid_high[ORDER];
      window_first <= comb_first_high[ORDER];
      cic_valid <= window_valid;
      cic_first <= window_first;
    end
  end

  // Data path of each component, I in part 0 and Q in part 1
  wire [PARTS*IN_W-1:0] parts_in = {cic_in_q, cic_in_i};
  wire [PARTS*HK_OBS_U_W-1:0] parts_u;

  assign cic_u_i = parts_u[0+:HK_OBS_U_W];
  assign cic_u_q = parts_u[HK_OBS_U_W+:HK_OBS_U_W];

  genvar part;
  generate
    for (part = 0; part < PARTS; part = part + 1) begin : g_part
      integer stage;

      // Input halves, the high half one cycle late
      wire [IN_W-1:0] part_in = parts_in[part*IN_W+:IN_W];
      wire [HK_OBS_CIC_W-1:0] in_ext = {{(HK_OBS_CIC_W - IN_W) {part_in[IN_W-1]}}, part_in};
      reg [HALF-1:0] in_high;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) in_high <= {HALF{1'b0}};
        else in_high <= in_ext[HK_OBS_CIC_W-1:HALF];
      end

      // Integrators
      reg [HALF-1:0] int_low[0:ORDER-1];
      reg [HALF-1:0] int_high[0:ORDER-1];
      reg int_carry[0:ORDER-1];
      reg [HALF-1:0] low_in[0:ORDER-1];
      reg [HALF-1:0] high_in[0:ORDER-1];

      always @(*) begin
        low_in[0]  = in_ext[HALF-1:0];
        high_in[0] = in_high;
        for (stage = 1; stage < ORDER; stage = stage + 1) begin
          low_in[stage]  = int_low[stage-1];
          high_in[stage] = int_high[stage-1];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (stage = 0; stage < ORDER; stage = stage + 1) begin
            int_low[stage]   <= {HALF{1'b0}};
            int_high[stage]  <= {HALF{1'b0}};
            int_carry[stage] <= 1'b0;
          end
        end else begin
          for (stage = 0; stage < ORDER; stage = stage + 1) begin
            {int_carry[stage], int_low[stage]} <=
                {1'b0, low_first[stage] ? {HALF{1'b0}} : int_low[stage]} + {1'b0, low_in[stage]};
            int_high[stage] <= (first_mark[stage] ? {HALF{1'b0}} : int_high[stage]) +
                high_in[stage] + {{(HALF - 1) {1'b0}}, int_carry[stage]};
          end
        end
      end

      // Combs
      reg [HALF-1:0] comb_low[0:ORDER];
      reg [HALF-1:0] comb_high[0:ORDER];
      reg [HALF-1:0] delay_low[0:ORDER-1];
      reg [HALF-1:0] delay_high[0:ORDER-1];
      reg comb_borrow[0:ORDER-1];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          comb_low[0]  <= {HALF{1'b0}};
          comb_high[0] <= {HALF{1'b0}};
        end else begin
          if (pick) comb_low[0] <= int_low[ORDER-1];
          if (comb_valid[0]) comb_high[0] <= int_high[ORDER-1];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (stage = 0; stage < ORDER; stage = stage + 1) begin
            comb_low[stage+1]  <= {HALF{1'b0}};
            comb_high[stage+1] <= {HALF{1'b0}};
            delay_low[stage]   <= {HALF{1'b0}};
            delay_high[stage]  <= {HALF{1'b0}};
            comb_borrow[stage] <= 1'b0;
          end
        end else begin
          for (stage = 0; stage < ORDER; stage = stage + 1) begin
            if (comb_valid[stage]) begin
              {comb_borrow[stage], comb_low[stage+1]} <= {1'b0, comb_low[stage]} -
                  {1'b0, comb_first[stage] ? {HALF{1'b0}} : delay_low[stage]};
              delay_low[stage] <= comb_low[stage];
            end

            if (comb_valid_high[stage]) begin
              comb_high[stage+1] <= comb_high[stage] -
                  (comb_first_high[stage] ? {HALF{1'b0}} : delay_high[stage]) -
                  {{(HALF - 1) {1'b0}}, comb_borrow[stage]};
              delay_high[stage] <= comb_high[stage];
            end
          end
        end
      end

      // Normalization, bits 5r+15 down to 5r-9 then a half-up rounding step
      // The bits below the window only decide ties, which the half-up step settles
      /* verilator lint_off UNUSEDSIGNAL */
      wire [HK_OBS_CIC_W-1:0] comb_out = {comb_high[ORDER], comb_low[ORDER]};
      /* verilator lint_on UNUSEDSIGNAL */
      reg [PICK_W-1:0] window;
      reg [PICK_W-1:0] window_s1;
      reg [HK_OBS_U_W-1:0] part_u;

      always @(*) begin
        case (cic_ratio_log2)
          4'd4: window = comb_out[35:11];
          4'd5: window = comb_out[40:16];
          4'd6: window = comb_out[45:21];
          4'd7: window = comb_out[50:26];
          4'd8: window = comb_out[55:31];
          4'd9: window = comb_out[60:36];
          default: window = comb_out[65:41];
        endcase
      end

      // floor((w + 1) / 2) without the wider add
      wire [HK_OBS_U_W-1:0] rounded = window_s1[PICK_W-1:1] +
          {{(HK_OBS_U_W - 1) {1'b0}}, window_s1[0]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_s1 <= {PICK_W{1'b0}};
          part_u <= {HK_OBS_U_W{1'b0}};
        end else begin
          if (comb_valid_high[ORDER]) window_s1 <= window;
          if (window_valid) part_u <= rounded;
        end
      end

      assign parts_u[part*HK_OBS_U_W+:HK_OBS_U_W] = part_u;
    end
  endgenerate

endmodule
