# the two counts of a key are compared at one slice, the logic of every key being the same

[gold]
read_slang -D SYNTHESIS --top lia_pattern_pretrig -G NUM_SLICES=1 rtl/lia_common_pkg.sv rtl/lia_pkg.sv rtl/lia_pattern_pretrig.sv
prep -top lia_pattern_pretrig

[gate]
read_slang -D SYNTHESIS --top lia_pattern_pretrig -G NUM_SLICES=1 rtl/lia_common_pkg.sv rtl/lia_pkg.sv mutant/lia_pattern_pretrig.sv
prep -top lia_pattern_pretrig

[partition *]
merge *

[strategy sat]
use sat
depth 1
