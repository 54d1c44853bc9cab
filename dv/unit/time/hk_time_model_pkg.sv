// Timebase reference model, one call of eval and step per clock cycle
package hk_time_model_pkg;

  class hk_time_model;
    int lanes;
    longint unsigned t;
    bit sample;
    bit sample_prev;
    int load_countdown;
    longint unsigned load_value;

    // Outputs of the current cycle, valid after eval
    bit pulse;
    bit arm_clear;
    bit unarmed;
    bit restart;

    function new(int lanes = 4);
      this.lanes = lanes;
      reset();
    endfunction

    // The sample flops read high through reset, so a pulse needs a low sample first.
    function void reset();
      t = 0;
      sample = 1'b1;
      sample_prev = 1'b1;
      load_countdown = 0;
      load_value = 0;
      pulse = 1'b0;
      arm_clear = 1'b0;
      unarmed = 1'b0;
      restart = 1'b0;
    endfunction

    function void eval(bit sync_arm, longint unsigned sync_load);
      pulse = sample && !sample_prev;
      arm_clear = pulse && sync_arm && load_countdown == 0;
      unarmed = pulse && !arm_clear;
      restart = load_countdown == 1;
      if (arm_clear) load_value = sync_load;
    endfunction

    // sync_driven is the level of sync_in during this cycle, sampled at the coming edge.
    function void step(bit sync_driven);
      t = restart ? load_value : t + longint'(lanes);
      sample_prev = sample;
      sample = sync_driven;
      if (arm_clear) load_countdown = 3;
      else if (load_countdown > 0) load_countdown--;
    endfunction
  endclass

endpackage
