# M27 on the orthogonalizer, reduced build (ADC_PAR = 16)
[gold]
read_slang -G ADC_PAR=16 --top scv_ingest_orthogonalize rtl/common/scv_pkg.sv rtl/common/scv_sum_tree.sv rtl/ingest/scv_ingest_orthogonalize.sv
prep -top scv_ingest_orthogonalize
blackbox scv_sum_tree

[gate]
read_slang -G ADC_PAR=16 --top scv_ingest_orthogonalize rtl/common/scv_pkg.sv rtl/common/scv_sum_tree.sv build/mutants_work/M27/rtl/ingest/scv_ingest_orthogonalize.sv
prep -top scv_ingest_orthogonalize
blackbox scv_sum_tree

# The unchanged block-sum tree is a black box on both sides, because its bit-level partitions
# take far longer to build than to prove. Its inputs are still compared.
[strategy sat]
use sat
depth 2
