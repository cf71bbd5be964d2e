# Port clock alignment

# Have the virtual clock of the port delays follow the clock tree
puts "align_clocks: virtual clocks follow the clock tree"
align_virtual_clocks -follow
