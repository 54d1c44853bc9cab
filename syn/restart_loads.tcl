# Generic netlist of one unit for syn/restart_loads.py
yosys -import

set unit $::env(HK_UNIT)
set out $::env(HK_OUT)

read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $unit \
  -I $::env(HK_INC) {*}$::env(HK_FILES)
hierarchy -check -top $unit
setattr -mod -set keep_hierarchy 1 hk_copy_reg*

# Loads, taken before opt_dff folds the restart muxes into flop enables
yosys proc
flatten
opt_expr
opt_clean
opt -nodffe -nosdff
write_json $out/loads.json

# Rest of the coarse script
synth -flatten -top $unit -run coarse:fine
tee -q -o $out/stat.json stat -json

# Every flop has an asynchronous reset, and Yosys has no flop with both kinds.
# We tie rst_n high here so that opt_dff drops the asynchronous reset and
# turns the synchronous clears into $sdff cells.
yosys cd $unit
delete -input w:rst_n
connect -set rst_n 1'1
yosys cd ..
opt_expr
opt_dff
opt_clean
write_json $out/clears.json
