// Byte-masked merge of one register word, included inside a module that
// defines WORD_W.
  function [WORD_W-1:0] merge_word;
    input [WORD_W-1:0] old_value;
    input [WORD_W-1:0] new_value;
    input [WORD_W-1:0] mask;
    begin
      merge_word = (old_value & ~mask) | (new_value & mask);
    end
  endfunction
