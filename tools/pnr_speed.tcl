# Layout hook before global placement, for laypnr: a higher price of area for
# speed (set_opt_config -area_per_period), stored in the .odb for every later
# repair. At the default price the repair stopped 113 ps short on the port
# paths of the bridge and socket tile with a third of its core free.
set_opt_config -area_per_period $::env(PNR_AREA_PER_PERIOD)
