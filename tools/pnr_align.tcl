# Port clock alignment for laypnr

# Give clk_ports the arrival of clk at the registers, and keep it so at every step
align_virtual_clocks -follow clk_ports
