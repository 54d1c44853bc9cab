# Command sequencer against a reference queue, with a queue of 4 and a 10-bit time word.
# Band B's queue takes retune and gain only (SEQ_TYPES = 3).
[tasks]
prove_lanes4 prove lanes4
prove_lanes1 prove lanes1
cover_lanes4 cover lanes4
prove_band_b prove band_b
cover_band_b cover band_b

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
lanes4: read_slang -I. -G LANES=4 hk_copy_reg.v hk_seq.v hk_seq_fv.sv --top hk_seq_fv
lanes1: read_slang -I. -G LANES=1 hk_copy_reg.v hk_seq.v hk_seq_fv.sv --top hk_seq_fv
band_b: read_slang -I. -G LANES=4 -G SEQ_TYPES=3 hk_copy_reg.v hk_seq.v hk_seq_fv.sv --top hk_seq_fv
prep -top hk_seq_fv

[files]
../../../rtl/include/hk_defs.vh
../../../rtl/include/hk_seq_defs.vh
../../../rtl/include/hk_time_order.vh
../../../rtl/hk_copy_reg.v
../../../rtl/hk_seq.v
hk_seq_fv.sv
