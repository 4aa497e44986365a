rtl/sched/mrn_sched_arb.sv
rtl/sched/mrn_sched_fetch.sv
rtl/sched/mrn_sched_table_pkg.sv
rtl/sched/mrn_sched_table_entry.sv
rtl/sched/mrn_sched_table_field.sv
rtl/sched/mrn_sched_table_lock.sv
rtl/sched/mrn_sched_table_dispatch.sv
rtl/sched/mrn_sched_table_report.sv
rtl/sched/mrn_sched_table.sv
rtl/sched/mrn_sched_tag.sv
rtl/sched/mrn_sched_retire.sv
rtl/sched/mrn_sched.sv
