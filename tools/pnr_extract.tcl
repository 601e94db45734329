# extraction for the corner report: the parasitics go straight to the timer, without a coupling list or a
# SPEF, which keeps the memory of a full-size build within bounds
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $rules -for_timing
