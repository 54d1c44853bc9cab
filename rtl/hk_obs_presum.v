// First CIC section of the observation path, ratio LANES, one sum per block.
// The section is split into ratio-2 groups. A group filters its lanes with
// five pair sums (each lane plus the lane before it, lane 0 taking the last
// lane of the previous block) and keeps the odd lanes, so after log2(LANES)
// groups one lane is left and the section equals a fifth-order CIC of ratio
// LANES decimated on the last lane of each block. The I and Q components
// share one chain of first-block marks.
module hk_obs_presum (
    clk,
    rst_n,
    presum_in_i,
    presum_in_q,
    presum_in_first,
    presum_out_i,
    presum_out_q,
    presum_out_first
);
  // Shared constants, not every one is used in this module
  /* verilator lint_off UNUSEDPARAM */
  `include "hk_defs.vh"
  `include "hk_obs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer LANES = HK_LANES;
  parameter integer IN_W = 16;
  parameter integer OUT_W = 26;

  localparam integer PARTS = 2;
  localparam integer GROUPS = $clog2(LANES);
  localparam integer STAGES = HK_OBS_ORDER * GROUPS;

  // With one lane the section is empty and has no registers
  /* verilator lint_off UNUSEDSIGNAL */
  input wire clk;
  input wire rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LANES*IN_W-1:0] presum_in_i;
  input wire [LANES*IN_W-1:0] presum_in_q;
  input wire presum_in_first;
  output wire [OUT_W-1:0] presum_out_i;
  output wire [OUT_W-1:0] presum_out_q;
  output wire presum_out_first;

  // Sign extension of the mixed lanes, I lanes first
  wire [PARTS*LANES*IN_W-1:0] parts_in = {presum_in_q, presum_in_i};
  wire [PARTS*LANES*OUT_W-1:0] lanes_ext;
  wire [PARTS*OUT_W-1:0] parts_out;

  assign presum_out_i = parts_out[0+:OUT_W];
  assign presum_out_q = parts_out[OUT_W+:OUT_W];

  genvar stage;
  genvar part;
  genvar lane;
  generate
    for (lane = 0; lane < PARTS * LANES; lane = lane + 1) begin : g_ext
      wire [IN_W-1:0] value = parts_in[lane*IN_W+:IN_W];
      assign lanes_ext[lane*OUT_W+:OUT_W] = {{(OUT_W - IN_W) {value[IN_W-1]}}, value};
    end

    if (STAGES == 0) begin : g_single
      assign parts_out = lanes_ext;
      assign presum_out_first = presum_in_first;
    end else begin : g_groups
      for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
        localparam integer IN_LANES = LANES >> (stage / HK_OBS_ORDER);
        localparam integer DECIMATE = ((stage % HK_OBS_ORDER) == HK_OBS_ORDER - 1) ? 1 : 0;
        localparam integer OUT_LANES = (DECIMATE != 0) ? IN_LANES / 2 : IN_LANES;

        wire first_in;
        reg  first_out;

        if (stage == 0) begin : g_head_first
          assign first_in = presum_in_first;
        end else begin : g_link_first
          assign first_in = g_stage[stage-1].first_out;
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) first_out <= 1'b0;
          else first_out <= first_in;
        end

        for (part = 0; part < PARTS; part = part + 1) begin : g_part
          wire [ IN_LANES*OUT_W-1:0] data_in;
          reg  [OUT_LANES*OUT_W-1:0] data_out;

          if (stage == 0) begin : g_head
            assign data_in = lanes_ext[part*LANES*OUT_W+:LANES*OUT_W];
          end else begin : g_link
            assign data_in = g_stage[stage-1].g_part[part].data_out;
          end

          if (DECIMATE != 0) begin : g_pairs
            // Odd lanes only, each with the lane just before it in the same block
            for (lane = 0; lane < OUT_LANES; lane = lane + 1) begin : g_lane
              always @(posedge clk or negedge rst_n) begin
                if (!rst_n) begin
                  data_out[lane*OUT_W+:OUT_W] <= {OUT_W{1'b0}};
                end else begin
                  data_out[lane*OUT_W+:OUT_W] <= data_in[(2*lane+1)*OUT_W+:OUT_W] +
                      data_in[2*lane*OUT_W+:OUT_W];
                end
              end
            end
          end else begin : g_filter
            reg  [OUT_W-1:0] last_lane;
            wire [OUT_W-1:0] before_first = first_in ? {OUT_W{1'b0}} : last_lane;

            always @(posedge clk or negedge rst_n) begin
              if (!rst_n) last_lane <= {OUT_W{1'b0}};
              else last_lane <= data_in[(IN_LANES-1)*OUT_W+:OUT_W];
            end

            for (lane = 0; lane < OUT_LANES; lane = lane + 1) begin : g_lane
              wire [OUT_W-1:0] previous;

              if (lane == 0) begin : g_edge
                assign previous = before_first;
              end else begin : g_inner
                assign previous = data_in[(lane-1)*OUT_W+:OUT_W];
              end

              always @(posedge clk or negedge rst_n) begin
                if (!rst_n) data_out[lane*OUT_W+:OUT_W] <= {OUT_W{1'b0}};
                else data_out[lane*OUT_W+:OUT_W] <= data_in[lane*OUT_W+:OUT_W] + previous;
              end
            end
          end
        end
      end

      for (part = 0; part < PARTS; part = part + 1) begin : g_out
        assign parts_out[part*OUT_W+:OUT_W] = g_stage[STAGES-1].g_part[part].data_out;
      end

      assign presum_out_first = g_stage[STAGES-1].first_out;
    end
  endgenerate

endmodule
