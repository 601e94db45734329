rtl/flit/ptd_tx_arbiter_chk.sv
rtl/flit/ptd_flit_packer_chk.sv
rtl/flit/ptd_flit_unpacker_chk.sv
rtl/flit/ptd_rx_vc_buffer_chk.sv
