# Merge identical module copies

# The slang front end elaborates a module once per instance, so 96 identical
# sine units reach synthesis as 96 modules. Write the design out, merge the
# copies whose bodies match, and read the result back, so that each distinct
# module is mapped once.
set elaborated $::env(RESULTS_DIR)/1_1_yosys_elaborated.rtlil
set merged $::env(RESULTS_DIR)/1_1_yosys_merged.rtlil
write_rtlil $elaborated
puts [exec $::env(PYTHON_EXE) [file dirname [info script]]/merge_modules.py $elaborated $merged]
design -reset
read_rtlil $merged
hierarchy -check -top $::env(DESIGN_NAME)
file delete $elaborated
