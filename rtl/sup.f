+incdir+include
sup/eld_sup_timeline.v
sup/eld_sup_track.v
sup/eld_sup_parse.v
sup/eld_sup_entry_queue.v
sup/eld_sup_rogue.v
sup/eld_sup_window.v
sup/eld_sup_events.v
sup/eld_sup_lane.v
sup/eld_sup.v
