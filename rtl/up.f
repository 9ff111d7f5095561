+incdir+include
frame/eld_frame_line.v
up/eld_up_capture.v
up/eld_up_input.v
up/eld_up_pack.v
up/eld_up_buffer.v
up/eld_up_event.v
up/eld_up_merge.v
up/eld_up_payload.v
