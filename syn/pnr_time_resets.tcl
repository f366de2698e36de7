# Placement has buffered the synchronized reset, so its clear pins are timed
# from clock tree synthesis on.
unset_path_exceptions -to [all_registers -async_pins]
