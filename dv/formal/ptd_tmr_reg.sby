[tasks]
copy0 prove
copy1 prove
copy2 prove
double
cover

[options]
prove: mode prove
double: mode prove
double: expect fail
cover: mode cover
cover: depth 6

[engines]
prove: abc pdr
double: abc pdr
cover: smtbmc yices

[script]
read_slang --top ptd_tmr_reg_fv ptd_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_tmr_reg_fv.sv
hierarchy -top ptd_tmr_reg_fv
proc
flatten
copy0: cutpoint ptd_tmr_reg_fv/u_upset.copy0_q
copy1: cutpoint ptd_tmr_reg_fv/u_upset.copy1_q
copy2: cutpoint ptd_tmr_reg_fv/u_upset.copy2_q
double: cutpoint ptd_tmr_reg_fv/u_upset.copy0_q ptd_tmr_reg_fv/u_upset.copy2_q
cover: cutpoint ptd_tmr_reg_fv/u_upset.copy1_q
prep -top ptd_tmr_reg_fv

[files]
rtl/common/ptd_pkg.sv
dv/formal/ptd_formal_pkg.sv
rtl/common/ptd_tmr_voter.sv
rtl/common/ptd_tmr_reg.sv
dv/formal/ptd_tmr_reg_fv.sv
