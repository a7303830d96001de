# Row m114 against the unmutated test sequencer

[gold]
read_slang -I rtl rtl/shell/chx_data_test.v --top chx_data_test
prep -top chx_data_test

[gate]
read_slang -I rtl build/mutant-equiv/m114/mutant.v --top chx_data_test_mutant
prep -top chx_data_test_mutant
rename chx_data_test_mutant chx_data_test

[strategy sat]
use sat
depth 5
