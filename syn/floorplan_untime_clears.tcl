# clear pins out of timing until placement
set_false_path -to [all_registers -async_pins]
