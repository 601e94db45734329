[tasks]
slot
seq
data
cover
miss_data
miss_seq

# miss_data: must fail on a_delivered_tracked
# miss_seq: must fail on a_accepted_flit

[options]
slot: mode prove
slot: timeout 2700
seq: mode bmc
seq: depth 66
seq: timeout 2700
data: mode bmc
data: depth 36
data: timeout 2700
cover: mode cover
cover: depth 100
cover: timeout 2700
miss_data: mode bmc
miss_data: depth 36
miss_data: expect fail
miss_seq: mode bmc
miss_seq: depth 36
miss_seq: expect fail

[engines]
slot: abc scorr; dc2; pdr
miss_data: abc scorr; dc2; bmc3
miss_seq: abc scorr; dc2; bmc3
seq: abc scorr; dc2; bmc3
data: abc scorr; dc2; bmc3
cover: smtbmc yices

[script]
slot: read_slang --top ptd_retry_fv -G CHECK_DATA=0 -G CHECK_SEQ=0 -G CHECK_FLOW=0 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_enc.sv ptd_secded_fix.sv ptd_secded_dec.sv ptd_crc32.sv ptd_ram_1p.sv ptd_scrubber.sv ptd_replay_buffer.sv ptd_retry_tx.sv ptd_retry_rx.sv ptd_retry_fv.sv
miss_data: read_slang --top ptd_retry_fv -G CRC_MISS=1 -G CHECK_SEQ=0 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_enc.sv ptd_secded_fix.sv ptd_secded_dec.sv ptd_crc32.sv ptd_ram_1p.sv ptd_scrubber.sv ptd_replay_buffer.sv ptd_retry_tx.sv ptd_retry_rx.sv ptd_retry_fv.sv
miss_seq: read_slang --top ptd_retry_fv -G CRC_MISS=1 -G CHECK_DATA=0 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_enc.sv ptd_secded_fix.sv ptd_secded_dec.sv ptd_crc32.sv ptd_ram_1p.sv ptd_scrubber.sv ptd_replay_buffer.sv ptd_retry_tx.sv ptd_retry_rx.sv ptd_retry_fv.sv
seq: read_slang --top ptd_retry_fv -G CHECK_DATA=0 -G CHECK_SEQ=1 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_enc.sv ptd_secded_fix.sv ptd_secded_dec.sv ptd_crc32.sv ptd_ram_1p.sv ptd_scrubber.sv ptd_replay_buffer.sv ptd_retry_tx.sv ptd_retry_rx.sv ptd_retry_fv.sv
data: read_slang --top ptd_retry_fv -G CHECK_DATA=1 -G CHECK_SEQ=0 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_enc.sv ptd_secded_fix.sv ptd_secded_dec.sv ptd_crc32.sv ptd_ram_1p.sv ptd_scrubber.sv ptd_replay_buffer.sv ptd_retry_tx.sv ptd_retry_rx.sv ptd_retry_fv.sv
cover: read_slang --top ptd_retry_fv -G CHECK_DATA=0 -G CHECK_SEQ=0 ptd_pkg.sv ptd_secded_pkg.sv ptd_formal_pkg.sv ptd_tmr_voter.sv ptd_tmr_reg.sv ptd_secded_enc.sv ptd_secded_fix.sv ptd_secded_dec.sv ptd_crc32.sv ptd_ram_1p.sv ptd_scrubber.sv ptd_replay_buffer.sv ptd_retry_tx.sv ptd_retry_rx.sv ptd_retry_fv.sv
hierarchy -top ptd_retry_fv
proc
flatten
cutpoint ptd_retry_fv/u_tx.crc_beat ptd_retry_fv/u_tx.crc_last ptd_retry_fv/u_rx.crc_beat ptd_retry_fv/u_rx.crc_last
setattr -unset keep
memory_map
setundef -zero -init
prep -top ptd_retry_fv
opt -full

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
