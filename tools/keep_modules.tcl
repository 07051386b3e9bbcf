# Layout hook for a block laid out with its parts kept as modules. Steps then
# add no port to a module and leave each port its own signal, so every part of
# the routed netlist keeps the ports of its RTL and can be proved alone.
set_opt_config -keep_module_ports 1
