[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL lia_crc32.sv lia_readout_link.sv lia_readout_link_check.sv --top lia_readout_link_check
prep -top lia_readout_link_check

[files]
../rtl/lia_crc32.sv
../rtl/lia_readout_link.sv
lia_readout_link_check.sv
