# Timing repair buffer limit

# Let timing repair after clock tree synthesis and after global routing insert buffers up to half
# the instance count, not the tool's 20 percent. Every port's hold check charges the inter-unit
# skew of syn/constraints.sdc, so each unit's inputs and memory pins need delay on over 2,000
# hold endpoints, and at 20 percent repair stopped short in the key and result units.
if {[llength [info procs fhd_repair_timing_base]] == 0} {
  rename repair_timing_helper fhd_repair_timing_base
  proc repair_timing_helper {args} {
    fhd_repair_timing_base {*}$args -max_buffer_percent 50
  }
}
