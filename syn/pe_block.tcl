# The PE netlist is linked in without parameters, and the timer reads no
# parameter list on a cell, so the overrides are taken off the PE instances.
foreach name {IACT_DEPTH WGT_DEPTH PSUM_DEPTH RELEASE_W IACT_OFFSET_W WGT_OFFSET_W PSUM_ADDR_W BYTE_SEL_W} {
  setparam -unset $name t:cn_pe
}
