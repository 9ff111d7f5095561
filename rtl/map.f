map/eld_map_builder.v
map/eld_map.v
