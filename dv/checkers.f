+incdir+checkers
checkers/eld_common_checkers.sv
checkers/eld_regs_checker.sv
checkers/eld_err_checker.sv
checkers/eld_up_checker.sv
checkers/eld_map_checker.sv
checkers/eld_dba_checker.sv
checkers/eld_table_checker.sv
checkers/eld_sup_checker.sv
checkers/eld_ingest_checker.sv
checkers/eld_rng_checker.sv
checkers/eld_async_fifo_order_checker.sv
checkers/eld_map_layout_checker.sv
checkers/eld_err_clear_checker.sv
checkers/eld_hint_checker.sv
checkers/eld_top_binds.sv
