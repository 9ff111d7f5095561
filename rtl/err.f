+incdir+include
err/eld_err_merge.v
err/eld_err_record.v
err/eld_err_records.v
