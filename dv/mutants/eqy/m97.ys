# The mutated line is the only difference, and its sum lands in the same 32 bits.
read_slang dv/mutants/eqy/m97_lemma.sv --top m97_lemma
prep -top m97_lemma
sat -prove same 1 -verify
