# Port clock alignment

# Let the virtual clock of the port delays follow the tree at the registers from here on
align_virtual_clocks -follow
