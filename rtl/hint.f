+incdir+include
hint/eld_hint_admit.v
