[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 2
cover: vcd off
prove: timeout 300
cover: timeout 300

[engines]
smtbmc yices

[script]
read_slang -D GOB_SIZE_FORMAL gob_pkg.sv gob_side_pkg.sv gob_bm_rowfind.sv gob_encoders_fv.sv --top gob_encoders_fv
prep -top gob_encoders_fv

[files]
../../../rtl/pkg/gob_pkg.sv
../../../rtl/side/gob_side_pkg.sv
../../../rtl/side/gob_bm_rowfind.sv
gob_encoders_fv.sv
