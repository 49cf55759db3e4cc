# Black boxes of the full-size synthesis

# Mark every box as kept. The flow's keep_hierarchy -min_cost needs a size for
# every module it meets, and it counts a kept module as zero in its parent.
foreach module $::env(SYNTH_BLACKBOXES) {
  setattr -mod -set keep_hierarchy 1 =$module
}
