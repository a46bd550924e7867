# Floorplan hook: the port clock of the constraints follows the clock tree,
# kept in the design for every later step
align_virtual_clocks -follow
