[tasks]
stream prove
mm prove
cover_stream cover
cover_mm cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
stream: read_slang --top ptd_credit_fv -G STREAM=1 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_fix.sv ptd_ram_2p.sv ptd_tx_arbiter.sv ptd_credit_report.sv ptd_rx_vc_buffer.sv ptd_credit_fv.sv
cover_stream: read_slang --top ptd_credit_fv -G STREAM=1 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_fix.sv ptd_ram_2p.sv ptd_tx_arbiter.sv ptd_credit_report.sv ptd_rx_vc_buffer.sv ptd_credit_fv.sv
mm: read_slang --top ptd_credit_fv -G STREAM=0 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_fix.sv ptd_ram_2p.sv ptd_tx_arbiter.sv ptd_credit_report.sv ptd_rx_vc_buffer.sv ptd_credit_fv.sv
cover_mm: read_slang --top ptd_credit_fv -G STREAM=0 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_fix.sv ptd_ram_2p.sv ptd_tx_arbiter.sv ptd_credit_report.sv ptd_rx_vc_buffer.sv ptd_credit_fv.sv
hierarchy -top ptd_credit_fv
proc
flatten
cutpoint ptd_credit_fv/u_buffer.rd_store
prep -top ptd_credit_fv

[files]
rtl/common/ptd_pkg.sv
rtl/common/ptd_secded_pkg.sv
dv/formal/ptd_formal_pkg.sv
rtl/common/ptd_tmr_voter.sv
rtl/common/ptd_tmr_reg.sv
rtl/common/ptd_secded_fix.sv
rtl/common/ptd_ram_2p.sv
rtl/flit/ptd_tx_arbiter.sv
rtl/flit/ptd_credit_report.sv
rtl/flit/ptd_rx_vc_buffer.sv
dv/formal/ptd_credit_fv.sv
