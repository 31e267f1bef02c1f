# Port clock alignment for laypnr

# Give the virtual port clock the tree's arrival at the registers, at every step
align_virtual_clocks -follow
