// slang options while no top level is listed

// Units take interface ports until the top module wires them
--allow-toplevel-iface-ports
