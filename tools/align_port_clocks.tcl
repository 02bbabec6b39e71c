# Layout hook: the virtual clock of the port delays follows the clock tree of
# the block, so that ports are timed against neighbours with a tree like it.
align_virtual_clocks -follow
