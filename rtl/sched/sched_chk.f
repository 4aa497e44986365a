rtl/sched/mrn_sched_chk.sv
