rtl/acq/sir_acq_queue.v
rtl/acq/sir_acq_issue.v
rtl/acq/sir_acq_fsm.v
rtl/acq/sir_acq_ctrl.v
