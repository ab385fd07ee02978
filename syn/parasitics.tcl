# Wire values of the platform, and reset timing once the cells are placed
source $::env(PLATFORM_DIR)/setRC.tcl

# The reset reaches every control flop and stays unbuffered until the repair after
# placement, so the stages before that time data pins only. From then on recovery and
# removal are checked like setup and hold.
set cells_unplaced 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![$inst isPlaced]} {
    set cells_unplaced 1
    break
  }
}
set ::sta_recovery_removal_checks_enabled [expr {!$cells_unplaced}]
