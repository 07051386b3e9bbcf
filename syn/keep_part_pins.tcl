# Floorplan hook for a block laid out with its parts kept as modules

# Under link_design -hier the dead-logic removal of the floorplan step takes a
# part output that the module around leaves open, or a part input that the
# part never reads, for dead logic and removes its driver. The proof of that
# part then fails, so we mark every net with a driver and no load dont-touch
# first. Such a net has a single pin, so it costs no routing or timing.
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
