# A net of the whole block can fan out to thousands of flops spread over the
# die (each unit's reset copy, the pass valid, the A2 advance). The resizer
# only buffers a net for slew and capacitance unless a fan-out limit is set,
# and then strings buffers along the wire instead of building a tree. The
# limit of 24 loads is about the fan-out that abc gives a net after its own
# buffering in the unit runs.
set_max_fanout 24 [current_design]
