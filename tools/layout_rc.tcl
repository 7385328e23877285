# wire values of the platform, then port delays that follow the clock tree
source $::env(PLATFORM_DIR)/setRC.tcl
align_virtual_clocks -follow
