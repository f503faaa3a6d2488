# Align the port clock with the unit's tree

align_virtual_clocks -follow
