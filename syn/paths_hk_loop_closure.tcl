# Loop paths of hk_loop_closure, sourced by timing.tcl
set core_unit u_core
set seg_unit u_seg
set stab_unit u_stab
set qz_unit u_qz
source $::env(HK_ROOT)/syn/loop_paths.tcl
