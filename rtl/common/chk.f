rtl/common/ptd_fifo_chk.sv
rtl/common/ptd_ram_2p_chk.sv
