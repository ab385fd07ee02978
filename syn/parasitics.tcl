# Wire values of the platform, and reset timing once the cells are placed
source $::env(PLATFORM_DIR)/setRC.tcl

# The synchronized reset reaches every flop and stays unbuffered until the repair
# after placement, so the stages before that time data pins only.
set cells_unplaced 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![$inst isPlaced]} {
    set cells_unplaced 1
    break
  }
}
if {$cells_unplaced} {
  set ::sta_recovery_removal_checks_enabled 0
}
