# the port clock stops following the tree, so that the report can give it each corner's span
align_virtual_clocks -stop
