# Floorplan hook for a block laid out with its parts kept as modules

# Under link_design -hier the floorplan's dead-logic removal takes the logic
# behind a part output that the module around leaves open, or behind a part
# input that the part never reads, for dead and removes it. The part then
# lacks a driven port of its RTL and its proof fails. Marking the nets without
# a load dont-touch is not enough, because a register that feeds itself and
# such a pin has a load and still goes. Each module was synthesized on its own
# and holds no other dead logic, so we skip the step for these blocks.
rename eliminate_dead_logic ""
proc eliminate_dead_logic {args} {
  puts "Dead-logic removal skipped for a block laid out in parts"
}

# Nets with a driver and no load stay dont-touch, so that no later step
# removes the last driver of an open pin
set kept 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL" || [llength [$net getBTerms]] > 0} {
    continue
  }
  set drivers 0
  set loads 0
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      incr drivers
    } elseif {[$iterm isInputSignal]} {
      incr loads
    }
  }
  if {$drivers > 0 && $loads == 0} {
    $net setDoNotTouch 1
    incr kept
  }
}
puts "Kept $kept nets with a driver and no load"
