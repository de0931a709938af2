# ports are timed against a virtual clock that follows the arrival of the tree at the registers
align_virtual_clocks -follow
