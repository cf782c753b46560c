# Hold uncertainty of the macros' clock pins back to the clock's own

unset_clock_uncertainty -hold [get_pins -hierarchical {*u_macro/clk *u_macro/wclk}]
