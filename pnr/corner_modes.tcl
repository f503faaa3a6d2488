# Wire values and timing modes

source $::env(PLATFORM_DIR)/setRC.tcl

# The flow sources this file right after the SDC in every step, so each
# corner gets its own timing mode here. In a single mode the virtual clock of
# the port delays takes one latency for the trees of both corners, and the
# fast corner would check output hold against the slow tree.
if {[llength [get_modes BC]] == 0} {
  set mode_sdc $::env(OBJECTS_DIR)/corner_modes.sdc
  write_sdc $mode_sdc

  # Read the fast libraries beside the slow ones
  foreach lib_file $::env(BC_LIB_FILES) {
    if {[lsearch -exact $::env(LIB_FILES) $lib_file] < 0} {
      read_liberty $lib_file
    }
  }

  # Give each corner its mode and scene
  set_mode WC
  read_sdc -mode WC $mode_sdc
  define_scene WC -mode WC -liberty $::env(WC_LIB_FILES)
  read_sdc -mode BC $mode_sdc
  define_scene BC -mode BC -liberty $::env(BC_LIB_FILES)
  set_mode WC

  # Name the scenes for the reports of the flow, which need one for power.
  # The libraries are read by now, so the flow no longer defines them.
  set ::env(CORNERS) {WC BC}
}
