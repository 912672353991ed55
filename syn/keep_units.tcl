# Keep the hierarchy of every unit in AME_UNITS
#
# The frontend gives each instance its own module, named after the module and
# the instance path (ame_book$ame_top.u_book), so we match on the prefix.
foreach unit $::env(AME_UNITS) {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
