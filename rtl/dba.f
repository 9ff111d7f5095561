+incdir+include
dba/eld_dba_read_channel.v
dba/eld_dba_fetch.v
dba/eld_dba_pass1.v
dba/eld_dba_divider.v
dba/eld_dba_hint.v
dba/eld_dba_share.v
dba/eld_dba_pass2.v
dba/eld_dba.v
