-F ../../build/gls/netlist.f
