+incdir+include
ingest/eld_ingest.v
