# Floorplan hook

# Bar the platform's excluded cells before the floorplan's timing repair, which
# would otherwise size gates down to them. The later stages bar them themselves.
set_dont_use $::env(DONT_USE_CELLS)
