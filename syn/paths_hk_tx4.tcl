# Loop paths of hk_tx4, sourced by timing.tcl and by paths_hk_tx4d.tcl
set core_unit u_core.u_loop.u_lf.g_four.u_core
set seg_unit u_core.u_loop.u_lf.g_four.u_seg
set stab_unit u_core.u_loop.u_stab
set qz_unit u_core.u_loop.u_qz
source $::env(HK_ROOT)/syn/loop_paths.tcl
