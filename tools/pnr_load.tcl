# Layout hook, sourced after each step has read its constraints

# Keep the platform's wire values
source $::env(PLATFORM_DIR)/setRC.tcl

# Let the virtual port clock follow the clock tree, so ports are timed against
# neighbours with a tree like this one
align_virtual_clocks -follow
