# Timing model and outline of a synthesized block
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_db $::env(STA_DB)
read_sdc $::env(STA_SDC)

# Buffer the ports as placement will, then the high-fanout nets as the unit timing does.
# Without the port buffers a model input would show its whole internal load, and a parent
# net that reaches many models from its own input (the reset) would stay unbuffered.
buffer_ports -buffer_cell BUFx2_ASAP7_75t_R
repair_design -pre_placement

# Write the slow-corner model that the parent unit links in place of the block
write_timing_model -library_name $::env(ABSTRACT_CELL) -cell_name $::env(ABSTRACT_CELL) \
  $::env(ABSTRACT_LIB)

# Give the block an outline with placed pins, because the parent's buffering skips
# nets that reach a pin without a location
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $::env(MAKE_TRACKS)
place_pins -hor_layers M4 -ver_layers M5 -min_distance 1 -min_distance_in_tracks
write_abstract_lef $::env(ABSTRACT_LEF)
