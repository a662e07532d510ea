# Hold margin of mst_toe.sdc
set_clock_uncertainty -hold 20 [get_clocks clk_port]
