+incdir+include
table/eld_table_scrub.v
table/eld_table_ev_merge.v
table/eld_table_inject.v
table/eld_table_host.v
table/eld_table_ctrl.v
table/eld_table_sla.v
table/eld_table_slots.v
table/eld_table_report.v
table/eld_table_hint.v
table/eld_table_state.v
table/eld_table_onu.v
