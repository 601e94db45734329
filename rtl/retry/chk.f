rtl/retry/ptd_scrubber_chk.sv
rtl/retry/ptd_replay_buffer_chk.sv
rtl/retry/ptd_retry_tx_chk.sv
rtl/retry/ptd_retry_rx_chk.sv
