rtl/retry/ptd_scrubber.sv
rtl/retry/ptd_replay_buffer.sv
rtl/retry/ptd_retry_tx.sv
rtl/retry/ptd_retry_rx.sv
