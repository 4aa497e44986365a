rtl/sched/mrn_sched_chk.sv
rtl/sched/mrn_sched_table_chk.sv
rtl/sched/mrn_sched_tag_chk.sv
rtl/sched/mrn_sched_prop.sv
rtl/sched/mrn_sched_prop_bind.sv
