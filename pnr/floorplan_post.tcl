# Time the unit reset from placement on

foreach mode {BC WC} {
  set_mode $mode
  unset_path_exceptions -from [get_ports rst_n]
}
