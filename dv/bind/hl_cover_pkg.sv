// Cover point counts

package hl_cover_pkg;

  // Append one count to the file named by +COVER_POINTS, if any
  function automatic void record(string name, int unsigned count);
    string path;
    int file;
    if (!$value$plusargs("COVER_POINTS=%s", path)) return;
    file = $fopen(path, "a");
    if (file == 0) begin
      $error("cannot open cover point file %s", path);
      return;
    end
    $fwrite(file, "%s %0d\n", name, count);
    $fclose(file);
  endfunction

endpackage
