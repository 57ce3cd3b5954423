# Layout hook after the floorplan, for laypnr. The virtual clock of the
# port delays follows the clock tree from here on; the .odb keeps it.
align_virtual_clocks -follow
