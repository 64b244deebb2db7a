# Port delay budget of every unit

# Share of the clock period taken outside the unit on each data port, as the
# maximum delay. Both flow configurations include this file, and the SDC
# files and the post-CTS hook read the values from the environment.
export KS_PORT_MAX_FRACTION = 0.30

# Hold budget in ps. Every input may change this long after the clock and no
# earlier, and every output must hold this long, so the two sides of a path
# between units assume the same time. It stays below the least clock-to-output
# of the library's flip-flops at BC (32.2 ps, DFFHQNx1 at the lightest load),
# so a flip-flop that drives a port directly always meets it.
export KS_PORT_HOLD_PS = 30

# Cell that drives every input, and the load on every output in fF (about
# four gate inputs and a short wire)
export KS_PORT_DRIVING_CELL = BUFx2_ASAP7_75t_R
export KS_PORT_LOAD_FF = 2.5
