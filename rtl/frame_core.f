+incdir+include
frame/eld_frame_core.v
