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
rtl/sched/mrn_sched_tag_share.sv
rtl/sched/mrn_sched_retire_order.sv
rtl/sched/mrn_sched_retire_offer.sv
rtl/sched/mrn_sched_ring.sv
rtl/sched/mrn_sched_log.sv
rtl/sched/mrn_sched_queue.sv
rtl/sched/mrn_sched.sv
