# Steps of the hierarchical layout give the modules no new ports, so that each routed module keeps
# the ports of its RTL and can be proved on its own. The setting goes in before every stage,
# because each stage loads the design anew.
set_opt_config -keep_module_ports 1
