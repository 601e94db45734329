[tasks]
copy0 prove
copy1 prove
copy2 prove
core0 prove
core1 prove
core2 prove
double
cover_copy cover
cover_core cover

[options]
prove: mode prove
prove: depth 3
double: mode prove
double: expect fail
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --top ptd_link_fsm_fv ptd_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_link_fsm_pkg.sv ptd_link_fsm_core.sv ptd_link_fsm.sv ptd_link_fsm_fv.sv
hierarchy -top ptd_link_fsm_fv
proc
flatten
copy0: cutpoint ptd_link_fsm_fv/u_upset.copy0_q
copy1: cutpoint ptd_link_fsm_fv/u_upset.copy1_q
copy2: cutpoint ptd_link_fsm_fv/u_upset.copy2_q
core0: cutpoint ptd_link_fsm_fv/u_upset.copy0_next
core1: cutpoint ptd_link_fsm_fv/u_upset.copy1_next
core2: cutpoint ptd_link_fsm_fv/u_upset.copy2_next
double: cutpoint ptd_link_fsm_fv/u_upset.copy0_q ptd_link_fsm_fv/u_upset.copy1_q
cover_copy: cutpoint ptd_link_fsm_fv/u_upset.copy1_q
cover_core: cutpoint ptd_link_fsm_fv/u_upset.copy2_next
prep -top ptd_link_fsm_fv

[files]
rtl/common/ptd_pkg.sv
dv/formal/ptd_formal_pkg.sv
rtl/common/ptd_tmr_voter.sv
rtl/link/ptd_link_fsm_pkg.sv
rtl/link/ptd_link_fsm_core.sv
rtl/link/ptd_link_fsm.sv
dv/formal/ptd_link_fsm_fv.sv
