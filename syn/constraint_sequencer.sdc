# Karakul-QRS timing constraints of the sequencer laid out alone

# The flow reads this file from a copy in its results folder, so the common
# constraints are found beside the file that SDC_FILE names
source [file join [file dirname $::env(SDC_FILE)] constraint.sdc]

# index_i is the sequencer's number, tied to a constant at each instance in
# both chips, so no path from it changes in operation. Timed as data it
# collected about 635 ps of hold buffers and left setup short into the
# timeline's cursor, so it is not timed.
set_false_path -from [get_ports {index_i[*]}]
