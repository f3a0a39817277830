# Keep each unit as its own module so that the area report can split them
# The slang frontend names every instance's module "<module>$<path>", so the
# units are matched by that prefix.
foreach unit $::env(GL_UNITS_PRESENT) {
  select -assert-min 1 "$unit\$*"
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}
