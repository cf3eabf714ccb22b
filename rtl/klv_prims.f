rtl/klv_rr_arbiter.sv
rtl/klv_prio_arbiter.sv
rtl/klv_wrr_arbiter.sv
rtl/klv_deficit_counters.sv
rtl/klv_share_deficits.sv
rtl/klv_queued_deficits.sv
rtl/klv_deficit_counters_checker.sv
rtl/klv_queued_deficits_checker.sv
rtl/klv_dwrr_arbiter.sv
rtl/klv_arbiter_checker.sv
rtl/klv_wait_counter.sv
rtl/klv_escalation_check.sv
rtl/klv_age_clock.sv
rtl/klv_fifo.sv
rtl/klv_fifo_checker.sv
rtl/klv_ram_1r1w.sv
rtl/klv_ram_1rw.sv
rtl/klv_reset_sync.sv
rtl/klv_lfsr.sv
rtl/klv_popcount.sv
