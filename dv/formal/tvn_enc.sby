[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 1300
cover: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove: read_slang -G Z=64 --top tvn_enc_formal tvn_pkg.sv tvn_code_pkg.sv tvn_write_report_if.sv tvn_keep_copy.sv tvn_fifo.sv tvn_crc_step.sv tvn_scrambler.sv tvn_block_engine.sv tvn_enc.sv tvn_enc_formal.sv
cover: read_slang -G Z=64 -G Cooperative=1 --top tvn_enc_formal tvn_pkg.sv tvn_code_pkg.sv tvn_write_report_if.sv tvn_keep_copy.sv tvn_fifo.sv tvn_crc_step.sv tvn_scrambler.sv tvn_block_engine.sv tvn_enc.sv tvn_enc_formal.sv
prep -top tvn_enc_formal
# buffer entries as flops split by the bits that are read, so that the codeword
# bits nothing reads fall away
memory_map
# the cover search needs no assertion, and without them no codeword bit is read
cover: chformal -assert -remove
splitcells
opt_clean

[files]
../../rtl/common/tvn_pkg.sv
../../rtl/common/tvn_code_pkg.sv
../../rtl/common/tvn_write_report_if.sv
../../rtl/common/tvn_keep_copy.sv
../../rtl/common/tvn_fifo.sv
../../rtl/common/tvn_crc_step.sv
../../rtl/common/tvn_scrambler.sv
../../rtl/common/tvn_block_engine.sv
../../rtl/enc/tvn_enc.sv
tvn_enc_formal.sv
