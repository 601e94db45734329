rtl/common/ptd_pkg.sv
rtl/common/ptd_tmr_voter.sv
rtl/common/ptd_tmr_reg.sv
rtl/common/ptd_secded_pkg.sv
rtl/common/ptd_secded_enc.sv
rtl/common/ptd_secded_fix.sv
rtl/common/ptd_secded_dec.sv
rtl/common/ptd_crc32.sv
rtl/common/ptd_sync.sv
rtl/common/ptd_reset_sync.sv
rtl/common/ptd_fifo.sv
rtl/common/ptd_ram_1p.sv
rtl/common/ptd_ram_2p.sv
rtl/common/ptd_sram_1p_tiles.sv
rtl/common/ptd_sram_2p_tiles.sv
rtl/common/ptd_sram_1p_macro.sv
rtl/common/ptd_sram_2p_macro.sv
