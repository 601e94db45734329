rtl/retry/ptd_retry_tx.sv
rtl/retry/ptd_retry_rx.sv
