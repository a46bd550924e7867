  // Written by dv/upsets/upsets.py --reproducer-sites from the SITE lines of
  // dv/tests/cases/upset_*.py
  task automatic tad_upset_flip(input int site, input int unsigned bit_index,
                               output bit known, output string name);
    known = 1;
    case (site)
      default: begin
        known = 0;
        name = "";
      end
    endcase
  endtask
