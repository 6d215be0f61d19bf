// CHECKER COVER POINTS SEEN BY THE TESTBENCH
// The taps bound beside the checkers count the cycles in which a cover point's condition holds,
// so a case can require the point it aims at.
class vd_cover_hits;
  static longint unsigned hits[string];
  static bit levels[string];  // states that cases wait for, as of the last edge
  static longint unsigned tallies[string];  // cycles a measured signal was high

  static function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  static function bit level(string name);
    return levels.exists(name) ? levels[name] : 1'b0;
  endfunction

  static function longint unsigned count(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  static function longint unsigned tally(string name);
    return tallies.exists(name) ? tallies[name] : 0;
  endfunction

  static function void require(string name);
    vd_log::info($sformatf("COVER_POINT %s %0d", name, count(name)));
    vd_log::check(count(name) != 0, $sformatf("cover point %s not reached", name));
  endfunction
endclass
