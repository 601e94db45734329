rtl/flit/ptd_tx_arbiter.sv
rtl/flit/ptd_flit_packer.sv
rtl/flit/ptd_credit_report.sv
rtl/flit/ptd_flit_unpacker.sv
rtl/flit/ptd_rx_vc_buffer.sv
