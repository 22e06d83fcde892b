# ============================================================================
# pilot_delay.sby
# Exact delay of the pilot data delay in register files
# ============================================================================

[tasks]
prove
prove5120
cover

[options]
prove: mode prove
prove: depth 24
prove5120: mode prove
prove5120: depth 20
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

# 769 bits is two pointer groups, both in register files. The register file
# model reads an unknown word from the row being written or after an idle
# clock, and setundef makes it a free value in every clock, so that no proof
# rests on an unknown taken as zero.
[script]
plugin -i slang
prove: read_slang -G WIDTH=769 --top bmj_pilot_data_delay_formal bmj_pkg.sv fakeregfile_64x64.sv bmj_ram_out.sv bmj_ram_1r1w.sv bmj_pilot_data_delay.sv bmj_pilot_data_delay_formal.sv
prove5120: read_slang --top bmj_pilot_data_delay_formal bmj_pkg.sv fakeregfile_64x64.sv bmj_ram_out.sv bmj_ram_1r1w.sv bmj_pilot_data_delay.sv bmj_pilot_data_delay_formal.sv
cover: read_slang -G WIDTH=769 --top bmj_pilot_data_delay_formal bmj_pkg.sv fakeregfile_64x64.sv bmj_ram_out.sv bmj_ram_1r1w.sv bmj_pilot_data_delay.sv bmj_pilot_data_delay_formal.sv
hierarchy -top bmj_pilot_data_delay_formal
proc
setundef -anyseq
prep -top bmj_pilot_data_delay_formal

[files]
../../../rtl/pkg/bmj_pkg.sv
../../../rtl/macros/fakeregfile_64x64.sv
../../../rtl/common/bmj_ram_out.sv
../../../rtl/common/bmj_ram_1r1w.sv
../../../rtl/pilot/bmj_pilot_data_delay.sv
bmj_pilot_data_delay_formal.sv
