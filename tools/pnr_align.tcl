# the port clock follows the tree from here on, and the .odb keeps it so for later steps
align_virtual_clocks -follow
