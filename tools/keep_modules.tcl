# Kept module ports in the router

# Set before the first step, because the design keeps the setting and later
# steps would otherwise move logic and buffers across the ports of the parts
set_opt_config -keep_module_ports 1
puts "keep_modules: ports of the kept modules held"
