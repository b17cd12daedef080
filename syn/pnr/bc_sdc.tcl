# The flow's constraints name the input driver by its library at WC. The
# copy for BC names the same cell in the fast library.
proc write_bc_sdc {wc_sdc bc_sdc} {
  set handle [open $wc_sdc]
  set text [string map {_RVT_SS_ _RVT_FF_} [read $handle]]
  close $handle
  set handle [open $bc_sdc w]
  puts -nonewline $handle $text
  close $handle
}
