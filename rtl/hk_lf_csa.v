// Carry-save tree of 3:2 compressors, N words in, a sum and carry pair out
module hk_lf_csa (
    csa_in,
    csa_sum,
    csa_carry
);

  parameter integer N = 3;
  parameter integer W = 28;

  input wire [N*W-1:0] csa_in;
  output wire [W-1:0] csa_sum;
  output wire [W-1:0] csa_carry;

  function automatic integer count_after(input integer words, input integer levels);
    integer n;
    integer stage;
    begin
      n = words;
      for (stage = 0; stage < levels; stage = stage + 1) begin
        if (n > 2) n = (n / 3) * 2 + (n % 3);
      end
      count_after = n;
    end
  endfunction

  function automatic integer tree_depth(input integer words);
    integer n;
    integer stage;
    begin
      n = words;
      stage = 0;
      while (n > 2) begin
        n = (n / 3) * 2 + (n % 3);
        stage = stage + 1;
      end
      tree_depth = stage;
    end
  endfunction

  localparam integer LEVELS = tree_depth(N);
  localparam integer LAST = count_after(N, LEVELS);

  genvar g;
  genvar t;
  generate
    for (g = 0; g <= LEVELS; g = g + 1) begin : level
      localparam integer COUNT = count_after(N, g);
      wire [COUNT*W-1:0] words;

      if (g == 0) begin : inputs
        assign words = csa_in;
      end else begin : compress
        localparam integer PREV = count_after(N, g - 1);
        localparam integer GROUPS = PREV / 3;
        localparam integer REST = PREV - 3 * GROUPS;

        for (t = 0; t < GROUPS; t = t + 1) begin : fa
          wire [W-1:0] a = level[g-1].words[(3*t)*W+:W];
          wire [W-1:0] b = level[g-1].words[(3*t+1)*W+:W];
          wire [W-1:0] c = level[g-1].words[(3*t+2)*W+:W];
          wire [W-2:0] majority = (a[W-2:0] & b[W-2:0]) | (a[W-2:0] & c[W-2:0]) | (b[W-2:0] & c[W-2:0]);
          assign words[(2*t)*W+:W]   = a ^ b ^ c;
          assign words[(2*t+1)*W+:W] = {majority, 1'b0};
        end

        if (REST > 0) begin : pass
          assign words[(2*GROUPS)*W+:REST*W] = level[g-1].words[(3*GROUPS)*W+:REST*W];
        end
      end
    end

    if (LAST == 1) begin : single
      assign csa_sum   = level[LEVELS].words;
      assign csa_carry = {W{1'b0}};
    end else begin : pair
      assign csa_sum   = level[LEVELS].words[W-1:0];
      assign csa_carry = level[LEVELS].words[2*W-1:W];
    end
  endgenerate

endmodule
