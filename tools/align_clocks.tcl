# Layout hook before the floorplan: the virtual clock of the port budgets
# takes the clock latency of the unit's registers, and keeps it at every
# later step, before the tree too
align_virtual_clocks -follow
