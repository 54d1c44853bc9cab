// Wrapped time order, for a time word of TIME_ORDER_W bits set by the module

// Times wrap, so a is before b when a - b is negative as a signed word. The
// sign bit costs one carry chain, like a plain compare.
function automatic time_before;
  input [TIME_ORDER_W-1:0] time_a;
  input [TIME_ORDER_W-1:0] time_b;
  reg [TIME_ORDER_W-1:0] difference;
  begin
    difference  = time_a - time_b;
    time_before = difference[TIME_ORDER_W-1];
  end
endfunction

// A sample count as a time word, widened or cut without a width warning
function automatic [TIME_ORDER_W-1:0] time_samples;
  input integer samples;
  integer bit_index;
  begin
    time_samples = {TIME_ORDER_W{1'b0}};
    for (bit_index = 0; bit_index < TIME_ORDER_W && bit_index < 32; bit_index = bit_index + 1) begin
      time_samples[bit_index] = samples[bit_index];
    end
  end
endfunction
