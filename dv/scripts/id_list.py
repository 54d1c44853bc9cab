"""Read a list of one entry a line, an id or test name followed by its reason."""
import pathlib


def read_id_list(path):
    entries = {}
    path = pathlib.Path(path)
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                ident, _, text = line.partition(" ")
                entries[ident] = text.strip()
    return entries
