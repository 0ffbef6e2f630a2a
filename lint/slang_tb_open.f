// Testbench files with slang findings not fixed in this release: every warning in them is
// suppressed. The files and their findings are listed in lint/README.rst ("Open findings");
// a file leaves this list once it is clean.
