rtl/common/ptd_fifo_chk.sv
