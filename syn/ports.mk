# Port delay budget of every unit

# Share of the clock period taken outside the unit on each data port, as the
# maximum and the minimum delay. Both flow configurations include this file,
# and the SDC files and the post-CTS hook read the values from the environment.
export KS_PORT_MAX_FRACTION = 0.30
export KS_PORT_MIN_FRACTION = 0.05
