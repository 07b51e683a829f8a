rtl/ctrl/wjr_reg_access.sv
rtl/ctrl/wjr_regfile.sv
rtl/ctrl/wjr_pin_check.sv
rtl/ctrl/wjr_start_check.sv
rtl/ctrl/wjr_session_timers.sv
rtl/ctrl/wjr_abort_cause.sv
rtl/ctrl/wjr_lbist_ctrl.sv
rtl/ctrl/wjr_fail_group_queue.sv
rtl/ctrl/wjr_fail_collect.sv
rtl/ctrl/wjr_fail_log.sv
