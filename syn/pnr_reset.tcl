# Reset timing after the floorplan

# Drop the synthesis false path on the reset at the end of the floorplan, so that placement, clock
# tree synthesis and routing repair and report its recovery and removal checks. The floorplan still
# keeps it because the reset net drives every flop unbuffered until placement repairs its fanout.
puts "timing the reset from placement on"
unset_path_exceptions -from [get_ports rst_n]
