[tasks]
bmc_cut
reach_cut

[options]
mode bmc
bmc_cut: depth 45
reach_cut: depth 45
reach_cut: expect fail

[engines]
abc bmc3

[script]
bmc_cut: read_slang --top ptd_retry_fv -G CRC_CUT=1 -G REACH=0 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_enc.sv ptd_secded_fix.sv ptd_secded_dec.sv ptd_crc32.sv ptd_ram_1p.sv ptd_scrubber.sv ptd_replay_buffer.sv ptd_retry_tx.sv ptd_retry_rx.sv ptd_retry_fv.sv
reach_cut: read_slang --top ptd_retry_fv -G CRC_CUT=1 -G REACH=1 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_enc.sv ptd_secded_fix.sv ptd_secded_dec.sv ptd_crc32.sv ptd_ram_1p.sv ptd_scrubber.sv ptd_replay_buffer.sv ptd_retry_tx.sv ptd_retry_rx.sv ptd_retry_fv.sv
hierarchy -top ptd_retry_fv
proc
flatten
cutpoint ptd_retry_fv/u_tx.crc_beat ptd_retry_fv/u_tx.crc_last ptd_retry_fv/u_rx.crc_beat ptd_retry_fv/u_rx.crc_last
prep -top ptd_retry_fv

[files]
rtl/common/ptd_pkg.sv
rtl/common/ptd_secded_pkg.sv
dv/formal/ptd_formal_pkg.sv
rtl/common/ptd_tmr_voter.sv
rtl/common/ptd_tmr_reg.sv
rtl/common/ptd_secded_enc.sv
rtl/common/ptd_secded_fix.sv
rtl/common/ptd_secded_dec.sv
rtl/common/ptd_crc32.sv
rtl/common/ptd_ram_1p.sv
rtl/retry/ptd_scrubber.sv
rtl/retry/ptd_replay_buffer.sv
rtl/retry/ptd_retry_tx.sv
rtl/retry/ptd_retry_rx.sv
dv/formal/ptd_retry_fv.sv
