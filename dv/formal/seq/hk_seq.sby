# Bounded check that hk_seq neither loses nor duplicates a command, with a
# queue of 4 entries and 22 cycles from reset
[options]
mode bmc
depth 22

[engines]
abc bmc3

[script]
read_slang -I. hk_copy_reg.v hk_time.v hk_seq.v hk_seq_fv.sv --top hk_seq_fv
prep -top hk_seq_fv

[files]
../../../rtl/include/hk_defs.vh
../../../rtl/include/hk_seq_defs.vh
../../../rtl/hk_copy_reg.v
../../../rtl/hk_time.v
../../../rtl/hk_seq.v
hk_seq_fv.sv
