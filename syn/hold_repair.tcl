# Hold repair after the clock tree, with a larger buffer budget
#
# Port minimum delays are set against the ideal clock, so every input path
# needs about the clock tree's insertion delay of padding. Units with wide
# ports need more buffers than the default budget (a fifth of the instances).

repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
