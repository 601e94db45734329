#!/usr/bin/env bash
# usage: mutants_test_of.sh FILE
# The unit test expected to catch a fault in FILE.
case "$(basename "$1" .sv)" in
  ptd_crc32*) echo crc32 ;;
  ptd_secded*) echo secded ;;
  ptd_fifo*) echo fifo ;;
  ptd_ram_* | ptd_sram_*) echo ram ;;
  ptd_tmr_*) echo link_tmr ;;
  ptd_sync | ptd_sb_*) echo link_sberr ;;
  ptd_reset_sync) echo reset_sync ;;
  ptd_lane_* | ptd_prbs* | ptd_scrambler*) echo lane_rx_two_bad ;;
  ptd_link_*) echo link_watchdog ;;
  ptd_scrubber*) echo retry_scrub ;;
  ptd_replay_buffer*) echo retry_ecc ;;
  ptd_retry_*) echo retry_errors ;;
  ptd_rx_vc_buffer*) echo flit_buffer ;;
  ptd_tx_arbiter* | ptd_flit_* | ptd_credit_*) echo flit ;;
  ptd_axis_*) echo stream ;;
  ptd_axi_*) echo axi_bridges ;;
  ptd_regs*) echo regs ;;
  *) echo none ;;
esac
