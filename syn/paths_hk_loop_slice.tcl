# Loop paths of hk_loop_slice, sourced by timing.tcl
set core_unit u_loop.u_lf.g_four.u_core
set seg_unit u_loop.u_lf.g_four.u_seg
set stab_unit u_loop.u_stab
set qz_unit u_loop.u_qz
source $::env(HK_ROOT)/syn/loop_paths.tcl
