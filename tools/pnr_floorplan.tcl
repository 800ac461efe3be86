# The controllers' virtual clock follows the tree's latency from here on
align_virtual_clocks -follow
