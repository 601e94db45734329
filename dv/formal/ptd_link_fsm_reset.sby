[tasks]
window prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
read_slang --top ptd_link_fsm_reset_fv ptd_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_reset_sync.sv ptd_link_fsm_pkg.sv ptd_link_fsm_core.sv ptd_link_fsm.sv ptd_reset_window.sv ptd_link_fsm_reset_fv.sv
prep -top ptd_link_fsm_reset_fv

[files]
rtl/common/ptd_pkg.sv
dv/formal/ptd_formal_pkg.sv
rtl/common/ptd_tmr_voter.sv
rtl/common/ptd_reset_sync.sv
rtl/link/ptd_link_fsm_pkg.sv
rtl/link/ptd_link_fsm_core.sv
rtl/link/ptd_link_fsm.sv
dv/formal/ptd_reset_window.sv
dv/formal/ptd_link_fsm_reset_fv.sv
