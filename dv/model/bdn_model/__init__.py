"""Reference model of the Bandon-FBC tile format and DRAM layout."""
