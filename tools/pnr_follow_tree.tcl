# Port delays are on the virtual clock clk_ports, which from here on takes the arrival of the
# clock tree at our registers as its latency.
align_virtual_clocks -follow
